Test plan
=========

The top-level testbench drives ``alf_top`` through its real ports and checks every result against the C reference model. It is written from the interface specification and the port list only. Each test is one simulation run, selected with ``+test=NAME``, and ends with a line of the form ``N passed, N failed``. A check that cannot complete, such as a register access or a completion that never arrives, counts as failed. Every test also has a cycle watchdog sized to its own length (``+max_cycles=N`` overrides it), which fails the test and ends the run.

Testbench
---------

The testbench is made of plain SystemVerilog classes that share one clock and the interfaces of ``alf_tb_top``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Role
   * - Register driver
     - AXI4-Lite master. Presents address and data with random skew, random BREADY and RREADY, and can present a write and a read in the same cycle.
   * - Memory model
     - AXI4 slave with sparse 64-byte lines, a configurable read latency (200 cycles for the targets), random backpressure on every channel, reordering of read data across IDs, delayed write responses and error responses by address range. It has no limit on outstanding reads and records every write beat for the scoreboard.
   * - LLR source
     - Answers every LLR request in order. Per job it can delay, stall mid-packet, skip, truncate, extend, cut the packet by a TUSER change, mislabel the ID, corrupt the check word, stop without TLAST, answer after the timeout or not answer. It can also hold a whole packet for a set number of counted cycles past its request, or send the next request's packet first and then its own, in both cases sending the late packet once the next request is out. It can also send packets with unknown IDs. The source is not reset with the block: it keeps every request that a reset abandons, and can send such a request's packet after the reset, either with random LLRs or whole, with the job's LLRs and the TUSER that the request gave it. It checks the ID and the 16-bit check word of every request against the request's number since reset and the EPOCH in force when its job was taken.
   * - Bit-stream source
     - Answers every bit request in order with K/64 beats of the job's information bits. Per job it can delay, stall mid-packet, truncate, extend, end the packet with a beat of another TUSER, mislabel the ID, corrupt the check word, skip, stop without TLAST, not answer, or hold a whole packet past its request as the LLR source does, and it can send packets with unknown IDs. Like the LLR source, it keeps the requests that a reset abandons and can send their packets whole afterwards, and it checks every request in the same way.
   * - Coded-stream sink
     - Holds TREADY low at random (or for a set time) and checks every coded beat against the model: data, the bit count in TUSER bits 39:32, TLAST, and that the beats of one block are not interleaved with another.
   * - Host model
     - Programs parameter sets and rings with the constants of the register header, writes descriptors, rings doorbells, and reads each completion record as soon as CQ_PROD moves, then advances CQ_CONS. Consumed slots are refilled with a poison pattern.
   * - Scoreboard
     - Holds the expected jobs per queue in ring order and checks each completion, the output buffer and the latency bound. It also checks every write and read of the block against the buffers the block may touch.
   * - HARQ buffer checks
     - Keep the expected image of every HARQ buffer (header and data, sums or 4-bit codes) from the model, in submission order, and compare memory with it after each job over the size of the buffer's format. They also check that HARQ buffers are read with ID 8 and written with ID 9 (the committing header also with an output ID), that the first write to a destination is a header with VALID clear and the job's HARQ_FMT as FORMAT, and that no access falls outside the buffer's size in its format.
   * - Port monitor
     - Keeps, for every cycle, the running count of cycles in which the environment held an AXI4 write address, write data or read address offer or a coded-stream beat, and of cycles with ``s_llr_tready`` high and with ``s_bit_tready`` high. It also records the first cycle of every completion record write offer, of every HARQ read (ID 8) and write (ID 9) offer, and of every beat of a late packet within its planned length. The latency rule is evaluated from these.

The register header is mirrored in an SV package. At the start of every test a small C function compiled with the header returns each constant, and the test fails if one differs from the mirror. The test then compares the header's check word and TUSER helpers with the rule of the interface specification for four EPOCH values and six request numbers (0, 1, 255, 256, 0x0103 and 0xFFFF).

Expected values
---------------

Encode jobs take their expected coded stream from the model encoder, and combining jobs take the source image and the rate-recovered values of their packet through the model combiner before the model decode. The model reads a source in the format that its header names and writes the destination image in the job's HARQ_FMT, rounding each sum of a 4-bit destination against the dither of its value index and the destination COUNT. A source that no job has stored is read from memory, header first, over the size of the format its header names. Transmissions of one block share its information bits and draw their own channel noise.

The descriptor checks of the interface specification are computed in the testbench, in their stated order, from the descriptor and the host's copy of the parameter set at the time of submission, the mod-4 rule of both codes and the duo-binary rules on K, P and S included. A job that passes them is run through the reference model (rate recovery and decode) with ``lanes`` set to the build's lane count, with the REP of its rate entry and with the CODE of its set, so its packet is REP times the kept values, each copy with its own noise. The model gives the status, hard decisions, iterations and the clip and non-zero counts. An input fault replaces the model status with the input status it must produce. The decode bound T(K, I) of the latency rule takes the window count M of the job's own code, so a duo-binary block of 16 windows with 32 lanes has twice the binary W. The model checks a combining job's source header against the job's CODE and writes CODE into the committing header.

The model has no stream matcher, so the testbench predicts the input statuses from the rules of the interface specification (sections Input timeout and Late packets). A request that times out or is passed over by a later request's packet fails with INPUT_TIMEOUT or INPUT_LABEL. Its packet, sent later, is drained and counted once in DROP_COUNT, and every other job decodes as the model says. For the latency rule, each beat of such a late packet within its planned length starts the timeout count of the oldest outstanding request again, exactly as a beat of that request's own packet.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Rule
   * - One completion
     - Every descriptor completes exactly once, in ring order per queue, at the slot the block is due to write. A record never overwrites a slot that the host has not consumed.
   * - Record
     - TAG, STATUS, ITERATIONS, QUEUE, DESC_INDEX, CLIP_COUNT, NONZERO_COUNT and K match. Reserved bits and bytes 0x10 to 0x3F are 0. TAG and K are 0 after a descriptor read error.
   * - Output buffer
     - For a decoded job, every one of the 64 + K/8 bytes was written, the header equals the first 16 bytes of the record, and the hard decisions equal the model bit for bit.
   * - No stray writes
     - Every strobed byte lies in the output buffer of a job in flight or in a completion ring. A failed job writes nothing, except a job failed by an output write error.
   * - Reads
     - The block reads only descriptor slots that hold a new descriptor, with ID 0.
   * - Latency
     - The rule of the interface specification (section "Completion latency"), for every job of every test: the record write is offered within 4,000 + T_I + H cycles of the reference point, each taken from the ports as that section describes. Every test prints its worst margin with the job that set it, and fails on any violation.
   * - Isolation
     - An output write lands only in the buffer of a job in flight that has already issued its input request, and all writes to one buffer carry the same AXI ID. A HARQ destination is written only while its store job is in flight, and no HARQ source of a job in flight is ever written. No HARQ buffer is read or written once the record of its last job has been read, so every access of a job, a read beat returning included, comes before its completion.
   * - No false OK
     - A block reported OK under a 16- or 24-bit CRC carries exactly the information bits that were encoded.
   * - Statistics
     - At the end of the campaign, every 64-bit event counter and ST_LAST_ERROR of every queue equals what the scoreboard counted from the published completions.
   * - Counters
     - At the end of every test, each 64-bit statistics counter of every queue (read low word first) and ST_LAST_ERROR match the completions seen, decode and encode apart, and DROP_COUNT matches the packets drained on both streams where that number is fixed by the test.
   * - Bus rules
     - Bursts are INCR of 64-byte beats, at most 16 beats, never across a 4 KB boundary (DR-9), with the fixed AW attributes. WLAST marks the last beat. Handshake signals of the block hold until accepted.
   * - Reset
     - Every valid and ready output of the block is low while ``rst_n`` is low and for three clock edges after it rises.
   * - Request payload
     - The check word, queue and tag of both input request channels are 0 in every cycle in which their valid is low (assertion ``a_req_idle_zero``), and a request holds its ID, check word and tag until it is accepted.
   * - Coded stream
     - An encode job that completes OK has sent exactly the model's coded beats, bit for bit, before its completion, and blocks follow the order of their bit requests. An encode job with any other status sends none. A job whose permutation collides issues no bit request.
   * - HARQ buffers
     - After a decoded store job, the destination holds the model's sums or codes and the header VALID, K, PSET, COUNT and FORMAT, and nothing is written past the size of its format (64 + 3K bytes, or 64 + 3K/2). After a store job fails past its header check (input error, collision, bus error, reset), its destination header is invalid, all zero but for FORMAT, which is the job's HARQ_FMT. That header is the first write to the destination and lands before the input request. A source buffer is never written. A job that fails with HARQ_MISMATCH, or with BUS_ERROR on its header read, issues no input request and writes nothing, and a source whose header names FORMAT 2 or 3 is read no further than its header. A decode job with HARQ_FMT set and HARQ_STORE clear touches no destination.

Tests
-----

Every test programs the same parameter sets. Rate entries 0, 1 and 2 are the reference rates 1/3, 2/3 and 8/9. The reference 8/9 entry (data 0xFEFE, parity 0x0005, period 16) keeps no value in phase 8, which the rule of the algorithm specification (section "Puncturing and transmission order") allows once per period. Rate entry 3 is a second 8/9 entry without an empty phase (data 0xFEFE, parity 0x0101, period 16). Every rate entry has REP = 1, except in the repetition tests (``rep_*``, ``enc_throughput_rep``, ``throughput_rep2``, ``throughput_rep4``) and the campaign, whose sets repeat in rate entries 4 to 7:

======  ===========  =============  ======  ===  ======
Entry   Data mask    Parity mask    Period  REP  R
======  ===========  =============  ======  ===  ======
4       0x0001       0x0001         1       2    1/6
5       0x0001       0x0001         1       3    1/9
6       0x0001       0x0001         1       4    1/12
7       0xFEFE       0x0005         16      3    8/27
======  ===========  =============  ======  ===  ======

At REP = 3 a run of three LLRs straddles two 64-LLR beats in every beat, and entry 7 at K = 128, 256 and 384 leaves 48, 32 and 16 LLRs in the last beat of the packet and 48, 96 and 16 bits in the last coded beat.

The duo-binary tests (``duo_*``, ``enc_throughput_duo`` and ``throughput_duo*``) also program sets 13 to 15 with CODE = 1. Set 13 has P = 67, S = [3, 13, 27, 5] and the 16-bit CRC of set 0, set 14 has the reference interleaver P = 9, S = [3, 13, 27, 5] with the same CRC and serves K = 128, where P = 67 is not below K/2, and set 15 is set 13 without a CRC. Their rate entries 0 to 3 are those above, and entries 4 to 7 are:

======  ===========  =============  ======  ===  ======
Entry   Data mask    Parity mask    Period  REP  R
======  ===========  =============  ======  ===  ======
4       0x0003       0x0001         2       1    1/2
5       0x0001       0x0001         1       2    1/6
6       0xFEFE       0x0005         16      2    4/9
7       0x0003       0x0002         2       1    1/2
======  ===========  =============  ======  ===  ======

Entry 4 keeps the parities Y of every couple and entry 7 the parities W, because a parity mask bit keeps Y at an even position and W at an odd one.

The quick tests run at the small build (one engine of four lanes) on seed 1, and the smoke test also runs from the random initial states of seeds 2 to 6. ``make -f dv/tb/tb.mk tb-test`` builds and runs all of them. ``tb-ship`` builds the shipped configuration (four engines of 32 lanes) and runs ``ship_smoke``, ``throughput``, ``throughput_rep2``, ``throughput_rep4``, a campaign of 200 jobs, ``duo_checks``, ``throughput_duo``, ``throughput_duo_1152``, ``r8_sizes``, ``r8_et`` and ``r8_alternate``. ``tb-campaign`` runs four campaigns of 500 jobs side by side at the small build, on seeds 1 to 4 from the initial state of seed 1. All three join ``make test``. ``tb-ship-harq`` runs ``throughput_harq``, ``throughput_harq_bresp``, ``throughput_harq4``, ``throughput_harq_8to4`` and ``throughput_duo_harq`` at the shipped configuration and joins ``make test`` after ``tb-ship``, whose build it reuses. ``run_tests.sh`` runs three tests at a time (``TB_PARALLEL`` sets the number), each with its own log, and totals them in the order given.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - What it does
     - Covers
   * - regs
     - Reset values (statistics included), field widths, reserved bits, byte strobes, read-only and clear-on-write registers (both words of each 64-bit counter), SLVERR outside the map, a read and a write of one register together
     - Register map
   * - smoke
     - One decode with early termination, one without CRC, one failed descriptor, with the interrupt raised and cleared
     - Basic flow
   * - masks
     - R = 2/3 (0x7E, 0x83, period 8) and R = 8/9 (0xFEFE, 0x0005, period 16) at K = 1,024 and 2,048, and the interleaver P = 9, S = [3, 13, 27, 5] at K = 128 for four rate entries
     - Reference values
   * - k_invalid
     - K of 896, 1,792, 7,168 (multiples of 7), above the largest K, not a multiple of 128, 0 and 64
     - K_INVALID
   * - desc_checks
     - Every DESC_INVALID condition, every PSET_INVALID condition, the check order, and the valid neighbours of each case
     - Descriptor checks
   * - p_not_coprime
     - P = 3 at K = 1,152, and the same set at K = 1,024
     - DR-5
   * - dr3_crc_poly
     - CRC length 24 with polynomial bit 0 clear, then erased and saturated blocks with valid CRC sets, none of which may report OK
     - DR-3, DR-11
   * - dr6_et
     - The same block twice with early termination, once more on another queue, and again as the first block after a reset
     - DR-6
   * - ilv_collision
     - P = 9, S = [3, 13, 27, 6] at K = 1,024 and 128, which fail with ILV_COLLISION at the descriptor checks, with no input request and nothing written to the output
     - DR-5
   * - input_short
     - TLAST 100, 64 and 1 LLRs early
     - Stream length
   * - input_stall
     - A stall of 500 cycles inside a packet, a packet that stops without TLAST until the timeout, and a late start
     - R2-1
   * - input_long
     - One and 200 LLRs too many
     - Stream length
   * - input_tuser_change
     - A packet cut by the next packet's TUSER
     - R2-1
   * - input_mislabel
     - A packet with an ID that is not outstanding; only its own job fails
     - R2-2
   * - input_bad_check
     - A packet with the right ID and a wrong check word
     - R2-2
   * - input_skip
     - A request left unanswered while the next one is answered
     - DR-2
   * - input_late
     - A packet sent after its request timed out, drained
     - DR-2
   * - input_unknown
     - Two packets with unknown IDs ahead of the real ones
     - DR-2
   * - input_unanswered
     - A request never answered
     - DR-2
   * - lead_time
     - Short jobs on three queues while a long job waits for its input
     - R2-6
   * - dr1_reorder
     - One long job, then 40 short and malformed jobs on one queue
     - DR-1
   * - dr8_slow_bresp
     - Write responses delayed 150 to 400 cycles while the host reads each record as soon as CQ_PROD moves
     - DR-8
   * - priority
     - Jobs on all four queues waiting for one engine, dispatched queue 0 first
     - Dispatch order
   * - pset_rewrite
     - A set rewritten and then invalidated while a checked descriptor that names it waits, and descriptors submitted after each change
     - R2-3
   * - reset_traffic
     - Reset with jobs in flight and requests unanswered, then a register write and read, a bit-stream beat and old-epoch packets from the first cycle after reset, then normal traffic
     - R2-5, reset
   * - bus_error
     - An error on a descriptor read, on an output write and on a completion record write (counted as a decode error with BUS_ERROR), then clears of a counter by its high word and of ST_LAST_ERROR
     - BUS_ERROR
   * - random
     - 150 jobs on four queues (``+jobs=N`` for more), about 60% well formed, the rest malformed descriptors, sets and input faults, with backpressure everywhere. A reserved control bit is drawn from bits 21 to 31 of word 0x04, because bit 20 is HARQ_FMT
     - Campaign
   * - enc_mixed
     - 16 encode jobs interleaved with 8 decode jobs on all four queues, K from 128 to 2,048, all four rate entries, including P = 9, S = [3, 13, 27, 5] at K = 128
     - Encoder, C5
   * - enc_full_beats
     - Encode jobs at K = 8,192 and 1,024 at the three reference rates, whose coded lengths fill whole 128-bit beats, first with TREADY always high and then at 40%. Every block must end with exactly one TLAST beat
     - Encoder, C5
   * - enc_closed_loop
     - At R = 1/3, 2/3 and 8/9, an encode job, then a decode job whose packet is the same coded bits through the model channel at high Es/N0. The decoded bits must equal the encoder's input
     - Encoder
   * - enc_stall
     - A stall of 500 cycles inside a bit-stream packet, a late start, a packet that stops without TLAST, a request never answered, each followed by good jobs on the queue
     - R2-1, R2-4
   * - enc_tuser_change
     - A bit-stream packet ended by a beat of another ID (INPUT_SHORT, one packet drained)
     - R2-1
   * - enc_mislabel
     - A packet with an ID that is not outstanding, one with a wrong check word, and one request skipped
     - R2-2, DR-2
   * - enc_unknown
     - Packets with unknown IDs before and between encode jobs, counted in DROP_COUNT
     - DR-2
   * - enc_short
     - Bit-stream packets 1, 7 and 100 beats short
     - Stream length
   * - enc_long
     - Bit-stream packets 1 and 20 beats long
     - Stream length
   * - enc_backpressure
     - TREADY of the coded stream at 25%, then held low for 3,000 cycles, with slow bit requests and beats
     - C5
   * - enc_reset
     - Reset in mid-encode, then a register write and read and a bit-stream beat from the first cycle after reset, then encode jobs again
     - Reset
   * - enc_collision
     - Encode jobs with P = 9, S = [3, 13, 27, 6] (ILV_COLLISION, no bit request, no coded beat) between good ones
     - DR-5
   * - enc_throughput
     - Ten encode jobs of K = 8,192 back to back on one ring at R = 1/3 (rate entry 0), then ten at R = 8/9 (rate entry 2), with bit requests answered at once, bit-stream packets without gaps and TREADY of the coded stream always high. Times the TLAST beats of the blocks after the first two of each rate, prints Gb/s at 533 MHz per rate and fails below 12 Gb/s. Every coded beat is checked bit-exact
     - Encoder throughput, DR-7, target
   * - harq_chase
     - Four R = 8/9 transmissions of one block at K = 1,024 and two R = 2/3 ones at K = 512, on alternating buffers, with the decoded bits and the stored sums checked after each
     - HARQ, C2
   * - harq_ir
     - Incremental redundancy at R = 8/9, then 2/3, then 1/3, on alternating buffers, at K = 1,024 and 2,048, checked after each transmission
     - HARQ, C2
   * - harq_saturation
     - Four saturated transmissions of the same signs: every sum is 31, 62, 93 and 124 in turn, with the clip counts of the model
     - HARQ, C2
   * - harq_mismatch
     - Source headers with another K, another parameter set and VALID clear, each failing alone with no input request and no write, between good jobs
     - HARQ_MISMATCH
   * - harq_dr4
     - A stored transmission, a truncated and a mislabeled retransmission, then a good one that combines with the intact source
     - DR-4
   * - harq_dr5
     - A colliding permutation, which fails at the descriptor checks and leaves both buffers as they were, then a source read error and a destination write error after the combine has started, each leaving the destination invalid, then a good job
     - DR-5
   * - harq_back_to_back
     - Eight combining jobs, two on each queue, submitted together
     - DR-10
   * - harq_order
     - Two jobs that name each other's destination, on one queue and on two queues with the later job on the higher-priority queue, which must run in order
     - C2 hazard
   * - harq_bus_error
     - Errors on a source header read (no input request), a source data read, a destination data write and a destination header write
     - BUS_ERROR
   * - harq_backpressure
     - Incremental redundancy and four combining jobs with 30% readiness on every AXI channel, 120-cycle read latency and slow write responses
     - HARQ, C2
   * - harq_reset
     - Reset in mid-combine, a register access and a bit-stream beat from the first cycle after reset, an invalid destination and an intact source, then the same combine again
     - Reset, DR-4
   * - harq4_chase
     - Six weak R = 8/9 transmissions of one block at K = 1,024 (Es/N0 of -2 dB) and three incremental-redundancy transmissions at K = 4,096, every one stored in the 4-bit format on alternating buffers, so that most sums fall between two levels and the rounding of each value changes with COUNT. Every decision and every stored code is checked after each transmission
     - 4-bit HARQ, rounding
   * - harq4_saturation
     - As ``harq_saturation``, stored in the 4-bit format. A stored magnitude must be level 5 or 6 (24 or 40) after the first transmission, 6 or 7 after the second and 7 (56) from the third on, and every code must equal the model's
     - 4-bit HARQ, top level
   * - harq4_levels
     - Three noiseless R = 1/3 transmissions of one block at K = 1,024 with LLR_SCALE 5, so every value adds 20, stored in the 4-bit format, then a fourth saturated with the wrong sign. Every value must be stored as 40 or 56 after the third, so the fourth must still decode OK, as the Code and fixed-point algorithm document (section HARQ storage) says of a stored magnitude above 31
     - 4-bit levels
   * - harq4_mismatch, harq4_dr4, harq4_dr5, harq4_bus_error, harq4_reset
     - ``harq_mismatch``, ``harq_dr4``, ``harq_dr5``, ``harq_bus_error`` and ``harq_reset`` with every source and destination in the 4-bit format: a header mismatch, a truncated and a mislabeled retransmission, a collision at the descriptor checks, a source read error and a destination write error after the combine has started, errors on the source header read and on the destination header write, and a reset during write-back. The sources hold random codes, 0b1000 among them. Every destination that fails after the checks must end with an invalid header of FORMAT 1, that of the collision must keep its contents, the source must stay intact, and the destination whose invalidating write fails must keep its earlier 4-bit commit
     - HARQ_MISMATCH, DR-4, DR-5, BUS_ERROR, reset
   * - harq4_reset_store
     - ``sr9_reset_store`` with every buffer in the 4-bit format: resets while the invalidating header write is held on either write channel, after which the destination must still hold its earlier 4-bit commit, byte for byte, and retransmissions must combine with both kept commits
     - SR-9, reset
   * - harq_fmt_alternate
     - Retransmissions whose stored format alternates: chase at R = 8/9 and K = 1,024 stored in 8, 4, 8 and 4 bits, incremental redundancy at K = 2,048 (R = 8/9, 2/3, 1/3 and 1/3) in the same order, and chase at R = 2/3 and K = 512 in 4, 8, 4 and 8 bits, so every job but the first converts one format into the other. Decisions, codes, sums and headers are checked after each transmission
     - Format conversion
   * - harq_fmt_invalid
     - Sources with FORMAT 2 and 3, combined alone and combined and stored in either format, between good jobs. Each must fail with HARQ_MISMATCH, issue no input request, read nothing beyond the header and leave its destination with an invalid header of its HARQ_FMT. Sources whose FORMAT byte is 0xF1 and 0xF0, whose bits 7:4 the block ignores, must combine as 4-bit and 8-bit binary sources (bits 3:2 hold CODE)
     - Header check
   * - harq_fmt_mixed
     - Eight combining and storing jobs at K from 128 to 2,048, two on each queue, submitted together, whose source format changes with every job and destination format with every second job, once without and once with 30% readiness on every AXI channel, 120-cycle read latency and slow write responses. Then two jobs on one queue that name each other's buffers, one reading 4 bits and writing 8, the other the reverse, and an 8-bit STORE job followed by a 4-bit STORE job on the same destination from a higher-priority queue, whose header writes must reach memory as invalid, commit, invalid, commit
     - Format changes between jobs, buffer hazards
   * - harq_fmt_desc
     - An encode descriptor with HARQ_FMT set, which must fail with DESC_INVALID. A decode job with HARQ_FMT set, no HARQ flag and an unaligned HARQ_DST, and combining jobs with HARQ_FMT set and HARQ_STORE clear on an 8-bit and a 4-bit source, which must decode as the model says and write no HARQ buffer
     - Descriptor checks
   * - cov_sweep
     - Decode jobs without early termination at K = 128, 256, 1,152 and 4,224, rate entries 0, 1, 2, 3 and 5, and MAX_ITER of 1, 2 and 5, one K at a time
     - Cover points
   * - cov_crc_miss
     - One decode job at K = 4,224, R = 8/9 (rate entry 2 of parameter set 0, 16-bit CRC), MAX_ITER = 5 and Es/N0 of 5 dB, with the block seed 625639372, whose decoded block passes the CRC with 287 wrong bytes in the design and the model alike
     - CRC check
   * - cov_early_stop
     - Three rounds of eleven K = 1,024 decode jobs with early termination and MAX_ITER = 16, at Es/N0 from -0.4 to 1.7 dB, then 21 more at R = 1/3 from -0.3 to 0.3 dB in steps of 0.03 dB, so blocks stop at different iterations, then a block with MAX_ITER = 1
     - Cover points
   * - cov_reset_busy
     - A mixed load of encode and decode jobs, reset 20, 150, 600, 1,500 and 3,000 cycles after submission with a register access in flight, then a reset while output writes wait for their responses, each followed by the first-cycle accesses of the reset tests, then normal traffic
     - Reset, cover points
   * - cov_harq_kinds
     - For combining, storing and combining-and-storing jobs, one job at a time ending with each status (OK, CRC_FAIL, NO_CRC, every check, every input failure, ILV_COLLISION, BUS_ERROR, and HARQ_MISMATCH for the combining kinds). Also a set invalidated and restored while a job that does not name it is queued, an encode descriptor with HARQ_STORE set, and a record write error on an encode job
     - HARQ, cover points
   * - cov_regs_checks
     - Ring sizes 0, 1, 13 and 15 written to DQ_SIZE and CQ_SIZE of every queue, which must read back clamped to 2 or 12. Writes and reads of the unmapped words 0x1C to 0x3C of parameter set 14, which must return SLVERR and read 0, while the S words of that set stay 0. Then decode descriptors with K of 129, 1,001 and 8,191, which fail with K_INVALID, and a good decode job
     - Register map, K_INVALID
   * - match_timer
     - With INPUT_TIMEOUT of 4 and then 7, packets whose beats are offered so that each is taken in an exact counted cycle after the beat before it, every other one in the last counted cycle, for plain jobs and for combining jobs whose source reads see a 200-cycle latency and 30% read-data readiness, which stalls the stream. The jobs must decode as the model says. A packet whose middle beat comes one counted cycle after the last one must fail with INPUT_TIMEOUT, and its rest is drained and counted in DROP_COUNT
     - MR-2
   * - match_last_cycle
     - With INPUT_TIMEOUT = 300, a beat in the last counted cycle that ends the packet short (INPUT_SHORT), that carries the next request's TUSER after half the packet (INPUT_SHORT, and the next job decodes), and that starts the next request's packet before the job's own packet (INPUT_LABEL, and the next job decodes)
     - MR-5
   * - match_packet_end
     - Packets that carry every LLR of the block without TLAST. One then stops and must fail with INPUT_TIMEOUT. One is followed by the next request's packet, and one by a TLAST beat with no TKEEP bit set. The interface gives no status for these two, so the test takes any input status or the model's, prints the status seen, and checks that the job after it decodes as the model says
     - MR-7
   * - match_id_wrap
     - A request that times out unanswered, 255 more requests that take the 8-bit ID counter back to its ID, EPOCH advanced, then a packet with that ID and the check word of the old EPOCH ahead of the new request's own packet. The old packet must be drained and counted in DROP_COUNT, and the new job must decode
     - MR-3
   * - match_id_reuse
     - On both streams at once, request 0 times out unanswered and 255 good jobs follow under the same EPOCH. Request 256 has ID 0 again with another check word, and ahead of its own packet the source sends the whole late packet of request 0, the failed job's LLRs or bits with the TUSER of request 0. Both late packets must be drained and counted in DROP_COUNT, the decode job must complete as the model says and the encode job must send its own coded beats
     - MR-3
   * - match_enc_long
     - Encode jobs with one and five bit-stream beats beyond K/64, at K = 8,192, 1,024 and 128, each between good encode jobs that hold the other input buffers, must fail with INPUT_LONG while every good job sends exactly the model's coded beats. Then a packet of K/64 beats without TLAST, which must fail with INPUT_TIMEOUT
     - MR-8
   * - sr1_reset_epoch
     - Queue 0 alone with parameter set 0 under a 24-bit CRC and EPOCH 0x20. 256 decode jobs of K = 128 complete OK on requests 0 to 255. Job X then takes request 256 (ID 0x00, check word 0x205B), and the source keeps its packet while ``rst_n`` is low for six cycles. Software sets up the queue and the set again and writes EPOCH 0x21 before it enables the queue, and job Y (K = 128, same set and rate, other information bits) takes request 0 (ID 0x00, check word 0x215A). The source then sends X's whole packet with the TUSER that X's request gave it, TLAST on its last beat, and then Y's packet. X's packet must be drained and DROP_COUNT must be exactly 1, and Y must complete OK with its own hard decisions, bit-exact to the model. Under the 8-bit check word both requests carried 0x7B, and Y decoded X's block
     - CW-1, SR-1, reset
   * - sr1_reset_epoch_bits
     - The case of ``sr1_reset_epoch`` on the bit stream: 256 encode jobs of K = 128, then job X's bit-stream packet (two beats) kept across the reset and sent whole ahead of job Y's. X's packet must be drained and counted once, and Y's coded beats must be Y's own, bit for bit
     - CW-1, SR-1, reset
   * - sr4_epoch
     - EPOCH changed with no request waiting, then while an LLR request and a bit request are offered and held, then before further jobs are taken. Every request must carry the check word of the EPOCH in force when its job was taken, so the two held requests keep the old one. Ahead of each job's own packet, a packet with its ID and the check word of the other EPOCH must be drained and counted in DROP_COUNT, and every job must decode or encode as the model says
     - SR-4
   * - sr9_reset_store
     - Three storing jobs (store only, combine and store, store only) whose destinations hold valid earlier commits, each reset while its invalidating header write is held on the write address channel or, after the address was taken, on the write data channel. No input request may be issued before that write has its response. After the reset the destination must still hold its earlier commit and the source its contents, byte for byte, and retransmissions that combine with both kept commits must match the model
     - SR-9, reset
   * - hs12_overlap
     - Eleven decode jobs whose buffers overlap: an output inside its own destination and one inside its own source, two destinations under different bases whose ranges overlap, a source stored into under another base, an output over another job's source header, two outputs at one address and a destination over them. Any status is taken and their buffers are not compared, but each job must complete exactly once, in ring order and within the latency bound, with every write inside a buffer of a job in flight. A combining and storing job, a decode job and an encode job on fresh buffers must then match the model
     - HS-12, no hang
   * - desc_rewrite
     - Four decode descriptors fetched while a long job holds the engine, whose slots are then rewritten with other tags, sizes and buffers, an encode OP, a HARQ store and an invalid set. Each job must complete as the descriptor that was read, and no slot may be read again
     - Descriptor ring
   * - cq_full
     - Nine jobs on a queue whose completion ring holds three records, none of them consumed. The block must issue exactly three requests and publish three records without writing a slot twice, and the other six jobs must complete once the records are consumed
     - Completion ring
   * - queue_disable
     - Three descriptors fetched while a long job holds the engine, then ENABLE cleared and two more submitted. While the other queues complete, the disabled queue must issue no request, fetch nothing more and keep BUSY set. Enabled again, it must complete all five in ring order
     - Dispatch
   * - store_same_dst
     - A STORE job, and while it is in flight a combining STORE job with the same destination on a higher-priority queue. The header writes of the destination must reach memory in the order invalid, commit, invalid, commit, and the buffer must end with the second job's sums and header from the model
     - Buffer hazards
   * - drop_both
     - Sixteen pairs of packets with unknown IDs, one to four beats long, sent on the LLR and the bit stream in the same cycles. DROP_COUNT must end at 32, and a decode and an encode job must then complete as the model says
     - DROP_COUNT
   * - sr3_timeout_write
     - INPUT_TIMEOUT written while an unanswered request is timed. Lowered from 20,000 to 200 after 1,000 counted cycles, the job must fail with INPUT_TIMEOUT within the latency bound taken from the write. Lowered to 1,000 after 300 counted cycles, it must fail after the 1,000th counted cycle and within the bound. Raised from 300 to 4,000 after 100 counted cycles, a packet sent after 1,000 counted cycles must decode as the model says. An unanswered bit request, with INPUT_TIMEOUT lowered from 20,000 to 200 after 1,000 counted cycles of the bit stream, must fail in the same way
     - SR-3
   * - sr5_long_rest
     - INPUT_LONG packets with one LLR too many in the TLAST beat, one LLR too many on a beat of its own, 200 LLRs too many, and one and five bit-stream beats too many, each followed by a good job. Each must fail with INPUT_LONG, and DROP_COUNT must not advance for the rest of the packet. Then, with INPUT_TIMEOUT = 16, a packet 40 beats too long with the next request outstanding. The drained rest counts for that request's timeout, so the next job must fail with INPUT_TIMEOUT, and its own packet, which starts after the failure, must be drained and counted once
     - SR-5
   * - rep_closed_loop
     - At R = 1/6 and 1/12 (rate entries 4 and 6), an encode job at K = 1,024 and 2,048, then a decode job whose packet is the same coded bits, each copy through the model channel with its own noise (Es/N0 of 0 and -3 dB, LLR_SCALE 4). Every coded beat and every decision is bit-exact with the model, the model's repeated stream equals its REP = 1 stream with each bit repeated, and the decoded bits must equal the encoder's input
     - Repetition, both streams
   * - rep_harq_scale
     - One block at K = 1,024 sent at REP = 1 and stored, at REP = 4 combined with it and stored in the other buffer, then at REP = 2 combined again, all at LLR_SCALE 6 and low Es/N0. Every stored sum, header and decision is bit-exact with the model
     - LW-3
   * - rep_late
     - LLR source at 30% of the stream rate, INPUT_TIMEOUT = 2,000 and 20 decode jobs at REP = 4 (rate entry 6) with early termination, on two queues. Every job is K = 8,192 (1,536 beats per packet, about 5,100 cycles at 30%), except the second, which is K = 1,024 with MAX_ITER = 2. The packet of the third job is held until 2,100 counted cycles after its request and then sent whole, once the next request is out. The held job must fail with INPUT_TIMEOUT, the other 19 must decode bit-exact, and DROP_COUNT must advance by one. ``+rep_k=N`` sets another K
     - LW-1
   * - rep_late_label
     - As ``rep_late``, with the packets of the third and the next request sent in swapped order. The third job is K = 4,096 with MAX_ITER = 1 (768 beats, about 2,560 cycles at 30%), because the one engine of the reduced build takes the next job while the third waits only if the third job's decode bound (1,112 cycles) is within LEAD_TIME. The third job must fail with INPUT_LABEL, its packet that follows must be drained and counted once, and the other 19 jobs must decode bit-exact
     - LW-1
   * - rep_late_bits
     - Bit source at 30% of the stream rate, INPUT_TIMEOUT = 300 and 20 encode jobs at K = 8,192 (128 beats per packet, REP = 4 on the coded stream). The packet of the third job is held until 330 counted cycles after its request and then sent whole. The held job must fail with INPUT_TIMEOUT, the other 19 must send exactly the model's coded beats, and DROP_COUNT must advance by one. The timeout is scaled to the 128-beat packet, which at 30% takes longer than it
     - LW-1, bit stream
   * - rep_straddle
     - Decode jobs at REP = 3 on the 1/3 masks (K = 256 to 1,280, LLR_SCALE 16, 255, 0 and 3, one with saturated copies of random sign) and on the 8/9 masks (K = 128, 256, 384 and 640, whose last beats are partial), encode jobs at both entries, and saturated blocks at REP 3 and 4 with LLR_SCALE 255 and 2. Every decision, clip and non-zero count and coded beat is bit-exact
     - Repetition, run sums, last beats
   * - rep_short_long
     - At REP = 2 and 3 and K = 512, packets 1, 2 and 129 LLRs short (ending inside a run) and 1, 2 and 64 LLRs long, each followed by a good REP = 2 job. Each must fail with INPUT_SHORT or INPUT_LONG and the next job must decode bit-exact
     - Stream length with repetition
   * - enc_throughput_rep
     - Eight encode jobs of K = 8,192 back to back at REP 2 and then REP 4 on the 1/3 masks (rate entries 4 and 6), set up as in ``enc_throughput``. Prints cycles per block and Gb/s at 533 MHz beside the bound of the coded stream (384 and 768 beats per block, 11.37 and 5.69 Gb/s), and fails only if a block takes fewer cycles than its coded beats. Reported, not a target
     - Encoder throughput with repetition, LW-4
   * - gate
     - One decode (K = 512, rate 2/3, 3 iterations), one encode (K = 512, rate 2/3) and one descriptor with a reserved control bit set, each on its own queue. The decode and the encode must end OK and the descriptor with DESC_INVALID, and every output, coded beat and completion must match the model. It is short enough to run on the top netlist (section Gate-level checks of the top)
     - Gate-level top
   * - smoke (initial states 2 to 6)
     - The smoke test from five further random initial states
     - Reset from any state
   * - ship_smoke
     - The smoke test, then twelve blocks of K = 1,024 to 8,192 on all four queues at once. Every engine must write decoded output (seen from the AXI ID of the output writes), and every block is bit-exact against the model
     - Ship build
   * - throughput
     - Ship build, 24 jobs of K = 8,192, R = 8/9 (rate entry 2, the reference masks), 6 iterations, no early termination, LLR stream at full rate, 200-cycle read latency and no backpressure. Counts the 16 blocks whose records are offered between the 4th and the 20th record offer, prints Gb/s at 533 MHz and fails below 9 Gb/s. Every block is checked bit-exact
     - DR-10, target
   * - throughput_harq
     - As ``throughput``, with every job combining a valid source HARQ buffer and storing a destination buffer. Expected sums, decisions and counts follow the combining rule of the HARQ combiner. Printed beside the plain figure
     - HARQ throughput
   * - throughput_harq_bresp
     - As ``throughput_harq``, with every write response returned 200 cycles after the last data beat of its burst (``+b_latency=N`` sets another latency). Fails below 9 Gb/s
     - HARQ throughput with write latency
   * - throughput_harq4
     - As ``throughput_harq``, with the all-zero source and the destination of every job in the 4-bit format. Fails below 9 Gb/s
     - 4-bit HARQ throughput
   * - throughput_harq_8to4
     - As ``throughput_harq``, with an 8-bit source and a 4-bit destination for every job. Fails below 9 Gb/s
     - Format conversion throughput
   * - throughput_rep2, throughput_rep4
     - Ship build, 16 jobs of K = 8,192 at R = 1/6 and 1/12 (rate entries 4 and 6), 6 iterations, no early termination, LLR stream at full rate, 200-cycle read latency. Counts the 8 blocks whose records are offered between the 4th and the 12th record offer and prints Gb/s at 533 MHz beside the bound of the LLR stream (768 and 1,536 beats per block, 5.69 and 2.84 Gb/s). Every block is checked bit-exact. Reported, not a target
     - Stream-bound decode throughput
   * - campaign
     - Seeded jobs on all four queues (``+jobs=N``), each kind drawn from a weight table: decodes at random SNR, noiseless, saturated and erased input; truncated, cut, overlong, mislabeled, wrong-check, skipped, stopped, late, unanswered and stalled input; every descriptor, K and parameter-set failure, K multiples of 7, a non-contention-free permutation; bus errors on descriptor reads, output writes and record writes. K is mostly 128, 1,024 or a small multiple of 128, with about one job in a hundred at 8,192, and every rate entry is drawn, entries 4 to 7 (REP 2, 3, 4 and 3) for 40% of the jobs, so decode, HARQ and encode jobs and every input fault also run with repetition. ``+campaign_rep=0`` keeps every entry at REP = 1. Three sets are rewritten through an invalid phase while jobs that name them are queued, so such a job completes either with PSET_INVALID or exactly as the model says. Backpressure and stream rates change every few thousand cycles, the AXI write channels and the coded stream are held for up to 3,000 cycles at random, and memory reads take 200 cycles. HARQ kinds combine with a source of random sums or codes, store only, fail the header check (VALID clear, another K, another set, or FORMAT 2 or 3), or meet a bus error on the source header, a source data beat or a destination data beat. The source and the destination of each HARQ job draw their format apart, so about half of the combining and storing jobs convert, and a quarter of the combining jobs that do not store set HARQ_FMT, which is ignored. Encode descriptors with HARQ_FMT set are among the descriptor failures. ``+campaign_harq_fmt=0`` keeps every buffer in the 8-bit format and draws the jobs of the campaign before the 4-bit format. Encode kinds run good blocks and every input fault of the bit stream. About a quarter of the jobs on well-formed sets draw a duo-binary set instead (set 6 with P = 3 and S = 0, and set 12 with P = 67, S = [3, 13, 27, 5] and an 8-bit CRC), so every kind also runs with the duo-binary code. Set 5 (not VALID), set 8 (whose rate entry 3 fails only the duo-binary permutation rules) and the rewritten set 15 hold CODE = 1 as well, and the campaign draws ILV_COLLISION from the descriptor checks, P not below K/2 at K = 128, duo-binary K that are odd multiples of 128 above 4,096 (K_INVALID with 32 lanes, decoded with 4) and HARQ sources of the other CODE. With 32 lanes it also draws bursts of three duo-binary blocks of K = 3,968 at 16 iterations, whose decode bound of 4,776 cycles meets engines that are already busy. ``+campaign_duo=0`` keeps every set binary. Every HARQ buffer is compared with the model at the end, as are the statistics registers with the completions
     - Campaign, latency, isolation

   * - duo_closed_loop
     - Duo-binary blocks at K = 128 (set 14), 1,024, 1,152, 3,968 and 8,192 (set 13), at R = 1/3, 2/3 and 8/9 and at the R = 1/2 and REP = 2 entries (every entry at K = 1,024, two to five entries at the other K). For each pair of K and rate entry: an encode job, then a decode job whose packet is the model's coded bits at Es/N0 of 15 dB, a noiseless random block with the 16-bit CRC, and an AWGN block. Every coded beat and every decision is bit-exact, the encode and the two clean decodes must end OK, and the decoded bits must equal the information sent. The 8/9 masks at K = 128 on set 14 leave two information words per coded block (flipping bits 0, 8, ..., 120 changes no coded bit), so there the clean decodes are compared with the model only
     - DB-1, DB-4, duo-binary code
   * - duo_alternate
     - Binary and duo-binary jobs in turn on one engine, at K = 128, 640, 1,152, 2,048 and 8,192 and rate entries 0 to 4, with early termination and two iterations. Then at K = 1,024 and 1,152 one payload decoded as binary, duo-binary, duo-binary and binary in a row with early termination, and encoded in the same order on the encoder. Every job must decode or encode bit-exact
     - Mode changes, early termination
   * - duo_harq
     - Duo-binary HARQ sequences on alternating buffers: chase at K = 1,024 stored in 8, 4 and 8 bits, incremental redundancy at K = 2,048 in 4, 8 and 4 bits, at K = 1,152, and at K = 128 on set 14. Then a duo-binary and a binary commit on set 13, whose CODE is changed between jobs, must hold CODE 1 and 0 in their headers. A binary job on the duo-binary commit, duo-binary jobs on the binary commit and a job on a source of the reserved CODE 2 must fail with HARQ_MISMATCH, issue no input request and leave their sources as they were, and then a retransmission of each code must combine with the kept commit of its own code. Binary sources in both formats whose headers hold CODE 0, as the released design writes them, must combine as before
     - HARQ header CODE
   * - duo_checks
     - CODE 2 and 3 give PSET_INVALID. Duo-binary K of 896, 1,792, 2,688 and 7,168 give K_INVALID. Duo-binary K of 4,224 and 7,808 give K_INVALID with 32 lanes and decode and encode with 4, beside 3,968, 4,096 and 4,352, which are valid in both, and a set that is not VALID but holds CODE = 1 gives K_INVALID at 4,224 with 32 lanes and PSET_INVALID with 4. P = 129 and S(0) = 128 give PSET_INVALID at K = 256 and are valid at K = 512 (a binary set with S(0) = 128 is valid at K = 256). Each right after a good duo-binary block on the engine, P = 1 and S = [0, 0, 2, 2] at K = 1,024 with CRC length 0 and 16, and P = 67 and S = [4, 14, 25, 9], which fails only the parity rule, must fail with ILV_COLLISION for decode and encode, with no input request, no output, no HARQ access and destination headers that stay as they were. The binary set with the same P and S decodes. Every check is made for decode and encode jobs, and the model's window counts, duo-binary K rule and permutation rules are compared with the testbench's own. Runs at both builds
     - DB-1, DB-3, descriptor checks
   * - duo_erasure
     - All-erasure duo-binary blocks at K = 128, 1,024, 1,152 and 4,096, with the 16-bit CRC and without, at R = 1/3, 8/9 and 1/6 with early termination. None may report OK
     - DR-3 for duo-binary
   * - duo_saturated
     - All-saturated duo-binary input with the opposite sign, with random signs and with the sent sign, at K = 128, 1,024, 1,152 and 2,048, at R = 1/3, 8/9 and 1/6 with LLR_SCALE 16, 255 and 2 in that order. Every decision, iteration count and clip count is bit-exact
     - State-metric bound
   * - duo_reset_decode
     - Reset while the engine decodes a duo-binary block of K = 8,192 (a third of its decode bound after its last input beat), a register write and read and a bit-stream beat from the first cycle after reset, then duo-binary and binary decodes and a duo-binary encode
     - Reset
   * - duo_reset_encode
     - Reset after ten coded beats of four duo-binary encode jobs of K = 4,096, the first-cycle accesses, then duo-binary encodes at every rate entry and a binary one
     - Reset
   * - enc_throughput_duo
     - ``enc_throughput`` on set 13: ten duo-binary encode jobs of K = 8,192 at R = 1/3 and ten at R = 8/9. Fails below 12 Gb/s
     - Duo-binary encoder throughput, target
   * - throughput_duo
     - ``throughput`` on set 13: duo-binary decode at K = 8,192, R = 8/9, 6 iterations, no early termination, behind the 200-cycle memory. Fails below 9 Gb/s
     - DB-5, target
   * - throughput_duo_harq
     - ``throughput_duo`` with every job combining and storing HARQ. Reported, not a target
     - Duo-binary HARQ throughput
   * - throughput_duo_1152
     - ``throughput_duo`` at K = 1,152, a block of 16 windows with 32 lanes. Reported, not a target
     - DB-1, 16-window blocks
   * - ilv_binary_check
     - P = 9, S = [3, 13, 27, 6] at K = 1,024, which breaks only the mod-4 rule, on a set with CRC length 0 and on one with 16, each behind a good decode job and a good encode job. A decode job with HARQ_COMBINE and HARQ_STORE on a valid source, and an encode job, must complete with ILV_COLLISION with no LLR or bit request, no output, no HARQ access and both HARQ buffers as they were, and the decode and encode jobs after them must match the model
     - Descriptor checks, mod-4 rule
   * - lead_time_max
     - LEAD_TIME at its largest value for the build (Interface document, section Dispatch, Largest LEAD_TIME), 2,220 with one engine of four lanes, with write responses 200 cycles after the last data beat and the LLR source at full rate. Twelve jobs on one queue at R = 8/9, every other one storing, of the block size and iteration bound that the rule makes worst (the largest decode bound plus window rows within LEAD_TIME, K = 8,192 at one iteration in this build), each dispatched while the job ahead has not started. Then, four times with the LLR source held, a short storing job on queue 0 dispatched behind such a job on queue 1, which must decode on the same engine. With more than one engine, jobs at K = 8,192 with 16 iterations, whose decode bound exceeds LEAD_TIME, first take the other engines. Every record must meet the latency bound, and the test prints its smallest margin. ``+lead_time=N``, ``+lt_k=N`` and ``+lt_iter=N`` set other values
     - Largest LEAD_TIME
   * - r8_sizes
     - Ship build. For each block size, one job per engine, with LEAD_TIME = 0 and the LLR source held until every job has its request, so that the four jobs land on the four engines: triple blocks at K = 128, 512, 1,024, 2,048, 4,096, 7,936 and 8,192 and pair blocks at K = 1,152, 3,200 (P = 73) and 7,808 (P = 59), at rate entries 0 to 3 with 3 or 4 iterations. Every block must decode with the model's status, iterations, counts and decisions, on all four engines and within the latency bound of the pair decode bound. The model's step kind and both decode bounds are compared with the testbench's own. K = 8,064, an odd multiple of 128, is a multiple of 7 and must fail with K_INVALID for decode and encode
     - Radix-8 step kinds
   * - r8_et
     - Ship build. Four blocks each at K = 8,192 and 7,936, R = 1/3, Es/N0 of 2 dB, early termination and MAX_ITER = 8, one per engine. The test draws seeds through the model until it has four whose CRC passes in iteration 2 (about two blocks in three at this Es/N0), and each block must stop OK after two iterations as the model does
     - Early termination on triple blocks
   * - r8_alternate
     - Ship build. Two rounds of triple blocks (K = 2,048 and 7,936), pair blocks (K = 1,152 and 7,808) and duo-binary blocks (K = 2,048 and 1,152 on set 13), one block of one kind per engine at a time, as in ``r8_sizes``, with early termination, so that every engine decodes the kinds in turn. Then 24 blocks of the three kinds mixed on all queues at the reset LEAD_TIME, so that loads overlap decodes of the other kinds. Every block must decode bit-exact
     - Step kind changes

The findings of the design review of the duo-binary mode are covered at the top level as follows. DB-1 (window count and decode bound of the 16-window blocks) is covered by ``duo_closed_loop`` at K = 1,152 and 3,968, by ``duo_checks`` at K = 4,224 and 7,808, by ``throughput_duo_1152`` and by the duo-binary bursts of the shipped campaign, whose latency is checked against the bound with the duo-binary W. DB-3 (a permutation that only the checker can reject) is covered by ``duo_checks``, DB-4 (swapped hard decisions) by every noiseless block of ``duo_closed_loop`` and DB-5 (warm-up length) by ``throughput_duo``. DB-2 is a finding of the lane and is covered by the lane's own testbench.

The findings of the design review of repetition are covered at the top level as follows. LW-1 (one late packet fails the jobs behind it) is covered by ``rep_late``, ``rep_late_label`` and ``rep_late_bits``, and by the late kinds of the campaign, which now run at every REP. LW-3 (LLR_SCALE lowered with REP) is covered by ``rep_harq_scale``. LW-4 (encode rate below R = 0.176) is measured by ``enc_throughput_rep``.

Reset
-----

Every flip-flop of the testbench builds starts at a random value (``--x-initial unique`` and ``+verilator+rand+reset+2``), and reset is the only thing that may set them. The top-level testbench folds every output port into one 64-bit signature per run from reset release on: each handshake output in every cycle, and each payload only while its valid is high. ``tb-test`` runs smoke from the random initial states of seeds 1 to 6 with the same test seed and fails unless all six runs end on the same signature, so an output that depends on a flop that reset leaves unset fails the target. The assertion ``a_quiet_in_reset`` also checks that no valid or ready output is high during reset and for three edges after it. This is the lower bound that the interface gives, so it holds with or without the release stage of the units: the present design raises its first ready output at the fourth edge after ``rst_n`` rises, and the design before the release stage raised it at the third, which passes as well. ``make -f dv/tb/tb.mk tb-test-macro`` repeats the quick tests and the comparison with the RAM wrappers on the macro models, whose read data is random outside the cycle after a read. The models draw that noise from a generator of their own, seeded from the initial-state seed, so that the testbench's own random sequence, and with it the stimulus, is the same as in the plain build.

Each run also prints one signature per output port (``port signature of SIG_AXI_W``, for example), so a difference can be traced to its port. With ``+port_trace=FILE`` the testbench writes every output of every cycle out of reset to a file, payloads only while their valid is high, and you can compare two such files from different initial states to find the first cycle and field that differ.

Verilator simulates two states, so this check never sees an unknown value. With ``--x-initial unique``, every four-state variable that the code does not initialize gets its own random value when the model is built, memories included, and every register of the RTL is declared as four-state ``logic``. Two-state variables (``bit``, ``int``) would start at zero instead, and the RTL holds none outside functions and combinational loops. ``--x-assign unique`` gives each explicit X assignment a random value of its own. Each of the six runs is therefore one concrete start, and a dependence on a register that reset leaves unset shows only where the six drawn values change a signature. The four-state start from unknown state, in which every register holds X until reset or a write sets it, runs on the lane (section Gate-level checks of the lane) and on the netlist of the reduced top (section Gate-level checks of the top), because Icarus cannot read the packages of the RTL or the class-based top-level testbench.

Last results
------------

These are the results of the targets as last run on the merged design, one after another on the shared 8-core machine, with Verilator at two build jobs. Build times depend on the load of the machine, and the longer of two runs is given.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Target
     - Result
     - Wall time
   * - ``tb-build`` (reduced build)
     - Builds
     - 2 to 3.5 minutes, and 8 to 11 minutes under a load of about 17
   * - ``tb-test``
     - Every quick test passes, the repetition tests included, and smoke leaves one output signature from the six initial states
     - 25 to 65 seconds, three tests at a time
   * - ``tb-campaign``
     - 2,000 jobs on seeds 1 to 4 with every job kind drawn, 1,194 at REP 1, 203 at REP 2, 419 at REP 3 and 184 at REP 4, all passing, smallest latency margin 2,254 cycles. Of their HARQ jobs, 126 read a source (51 of FORMAT 0, 71 of FORMAT 1, 3 of FORMAT 2 and 1 of FORMAT 3) and 130 stored a destination (67 in 8 bits and 63 in 4 bits), and 40 converted one format into the other. The four seeds took 275.0 s of simulation CPU time for 1,272,239 cycles
     - 35 seconds to 2.5 minutes, four seeds side by side, and 4.5 to 5 minutes on a machine loaded to two or three times its cores
   * - ``tb-build-ship`` (shipped build)
     - Builds
     - 4 to 7.5 minutes
   * - ``tb-ship``
     - ``ship_smoke``, ``throughput`` (9.63 Gb/s), ``throughput_rep2`` (5.68 Gb/s, 8 blocks in 6,151 cycles, against the LLR stream bound of 5.69 Gb/s), ``throughput_rep4`` (2.84 Gb/s, 8 blocks in 12,301 cycles, bound 2.84 Gb/s) and the campaign of 200 jobs pass. With the HARQ formats drawn, the campaign of 200 jobs passes again (299 checks, 6 of its jobs converting)
     - 35 seconds, and about 1 minute with the repetition tests
   * - ``tb-ship-harq``
     - ``throughput_harq`` passes, 9.89 Gb/s (16 blocks in 7,066 cycles), and ``throughput_harq_bresp`` passes, 9.88 Gb/s (16 blocks in 7,068 cycles). With 4-bit buffers, ``throughput_harq4`` passes at 9.69 Gb/s (16 blocks in 7,213 cycles), and ``throughput_harq_8to4`` with 8-bit sources and 4-bit destinations also at 9.69 Gb/s (7,213 cycles). Run with ``+b_latency`` before the 4-bit format, ``throughput_harq_bresp`` gave 9.72 Gb/s at 256 cycles, 7.70 at 320 and 6.16 at 400
     - 55 seconds, and about 40 seconds for the four tests three at a time

The rows above for ``tb-test`` and the tests of ``tb-ship`` other than the campaign are those of the design before the 4-bit format. On the merged design with the 4-bit format, the quick tests of the HARQ combiner were run: the thirteen ``harq4_*`` and ``harq_fmt_*`` tests, the eleven ``harq_*`` tests of the 8-bit format, ``cov_harq_kinds``, ``sr9_reset_store``, ``store_same_dst``, ``hs12_overlap``, ``rep_harq_scale`` and ``match_timer``, with ``regs``, ``smoke``, ``desc_checks``, ``random`` and ``gate``, and every one passed (2,043 checks). ``tb-campaign`` on seeds 1 to 4, ``tb-ship-harq`` and the shipped campaign of 200 jobs passed on it as well. On the design one change earlier, before the HARQ write buffer decided its room a cycle ahead, the campaign also passed on seeds 5 to 8 (2,754 checks, smallest margin 2,233 cycles), and ``throughput_harq`` gave 9.91 Gb/s and ``throughput_harq_bresp`` 9.93 Gb/s. The rest of ``tb-test``, the reset check of smoke from six initial states, ``tb-test-macro`` and the other tests of ``tb-ship`` were not run on their own on the merged design. Release 1.2 then passed ``.ci/run`` on a clean clone on all eight cores, and with it every target of ``make test``, ``tb-test-macro`` and the reset check included (740 s). Before the 4-bit RTL was merged, the campaign seeds 1 to 4 with ``+campaign_harq_fmt=0`` passed on the released design with the stimulus of the earlier campaign (smallest margin 2,238 cycles, as before).

Release 1.3, with the duo-binary mode, passed ``.ci/run`` on a clean clone with an empty HOME on all eight cores in 1,694 s, while a layout run and a synthesis run shared the machine: lint 130 s, ``make test`` 894 s with every target passing (among them ``tb-test`` with the duo-binary tests, ``tb-test-macro``, ``tb-campaign`` with 530 duo-binary jobs in its 2,000 and a smallest margin of 1,837 cycles, ``tb-ship`` with ``throughput_duo`` at 9.63 Gb/s, ``throughput_duo_1152`` at 3.46 Gb/s, ``duo_checks`` and the shipped campaign with 72 duo-binary jobs, and ``tb-ship-harq`` with ``throughput_duo_harq`` at 9.89 Gb/s), coverage 6 s, formal 141 s (42 tasks) and mutants 523 s (120 rows).
Repetition figures
------------------

The rates below R = 1/3 are bound by the streams, so they are reported beside their bounds and are not targets. Both were measured on the merged design.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Measured
     - Stream bound
   * - Encode, K = 8,192, R = 1/6 (REP 2 on the 1/3 masks), ``enc_throughput_rep``
     - 384 cycles per block, 11.37 Gb/s
     - 384 coded beats, 11.37 Gb/s
   * - Encode, K = 8,192, R = 1/12 (REP 4), ``enc_throughput_rep``
     - 768 cycles per block, 5.69 Gb/s
     - 768 coded beats, 5.69 Gb/s
   * - Decode, four engines, K = 8,192, R = 1/6, 6 iterations, ``throughput_rep2``
     - 5.68 Gb/s (8 blocks in 6,151 cycles)
     - 768 LLR beats, 5.69 Gb/s
   * - Decode, four engines, K = 8,192, R = 1/12, 6 iterations, ``throughput_rep4``
     - 2.84 Gb/s (8 blocks in 12,301 cycles)
     - 1,536 LLR beats, 2.84 Gb/s

Cover points
------------

The tests are built so that each of these is reached at least once. The scoreboard prints every completion with its status, so you can confirm them from the logs.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Cover point
     - Reached by
   * - Every status code
     - desc_checks, k_invalid, input tests, ilv_collision, bus_error, masks, harq_mismatch
   * - All 16 read bursts outstanding
     - throughput (200-cycle latency)
   * - Read data of two IDs interleaved
     - every test (the memory model reorders across IDs)
   * - Write data before its address
     - every test (random AW and W readiness)
   * - Ring wrap of descriptor and completion
     - random, dr1_reorder
   * - Reorder buffer full
     - dr1_reorder
   * - Record write while CQ_CONS lags
     - dr8_slow_bresp
   * - Interrupt set and cleared
     - smoke, bus_error
   * - Early termination before the bound
     - dr6_et, random
   * - Clip and non-zero counts at saturation
     - dr3_crc_poly (saturated modes), rep_straddle (saturated copies at REP 3 and 4)
   * - Every REP from 1 to 4, decode and encode (covergroup ``cg_rep``)
     - rep_straddle, rep_closed_loop, campaign
   * - A late packet on each stream, after a timeout and after a label failure (bins ``held`` and ``swapped``)
     - rep_late, rep_late_label, rep_late_bits
   * - Every pair of source and destination format, each conversion, a source header of FORMAT 2 or 3, and a failed store in each format (covergroup ``cg_harq_format``)
     - harq_fmt_alternate, harq_fmt_invalid, harq4_dr4, harq4_dr5, campaign
   * - Binary and duo-binary code by K class and rate entry (covergroup ``cg_code``)
     - duo_alternate, duo_closed_loop, campaign

Coverage
--------

Every testbench of ``make test`` is built with Verilator's line and covergroup counters (``--coverage-line --coverage-user``, set once in ``dv/coverage/coverage.mk``), so the test builds are the coverage builds. Each run writes its counts to ``build/coverage/TARGET/RUN.dat``. ``make coverage`` first runs every test target whose data is missing or older than the newest source under ``rtl/`` and ``dv/``, then merges every data file with ``verilator_coverage``, writes annotated sources to ``build/coverage/annotated`` and runs ``dv/coverage/report.py`` on the merged file. The report lists every file under ``rtl/`` and every point not reached in ``build/coverage/missed.txt``. It fails if a file is below the target, if a covergroup bin is not hit, if a data file or a line of it cannot be read, and on any exclusion that is wrong.

Code coverage
~~~~~~~~~~~~~

A line is a source line of a statement block that Verilator marks, and it is reached when any block that holds it has run. A branch is one arm of an ``if``, of a ``case`` or of the conditional operator. Counts are summed over instances, configurations and testbenches. The target is at least 90 % of lines and 90 % of branches in every RTL file, after exclusions.

The shipped-configuration build (``tb-build-ship``) is built without counters, because they would make its 6-minute build about 2.6 times longer, as they do for the reduced build. In its place ``make test`` also runs the 32-lane engine test (``make -f dv/unit/engine/engine.mk engine-test-32``), and ``make coverage`` merges its data. Paths that only four engines of 32 lanes reach at the top level are not covered.

The engine test also builds with 8 lanes (``make -f dv/unit/engine/engine.mk engine-test-8``), the size at which the engine top is laid out. It runs outside ``make test``, without coverage counters, and passed with 45 results and none failed in 49,761 cycles of its 370,000-cycle watchdog.

Verilator counts no arm of an ``if`` that ends in a ``return`` inside a function, so a function with branches assigns its result to a variable and returns it at the end, as ``windows_of_k`` of ``alf_engine_ctrl`` does. ``steps_of_k`` of ``alf_chan_loader``, ``clamp_size`` of ``alf_host_regs``, and ``step_metric`` and ``pair_spread`` of ``alf_lane_pkg`` still return from an arm, and those arms show as not reached whether they run or not.

Verilator places points only in code that some build elaborates. A generate branch that no build selects (the RAM macro mapping of the wrappers, for example) has no points and does not count against its file, so the figures say nothing about it. Expression and toggle coverage are not collected.

Exclusions
~~~~~~~~~~

A line or branch that no test reaches gets a test or a row in ``dv/coverage/exclusions.tsv``. A row gives the file (or the covergroup), the line or a range of lines (or the bin), the kind and the reason. The kind is ``line``, ``branch`` for every arm on the line, ``branch:ARM`` for one arm (``if``, ``else``, ``case``, ``cond_then`` or ``cond_else``), ``bin`` or ``file``. Only these reasons are accepted:

- unreachable by design, with the assertion or the section of the specification that says so;
- a defensive path that no legal stimulus reaches, such as the default arm of a fully decoded state;
- code that never runs in simulation, such as a constant function evaluated during elaboration;
- a file in which Verilator places no point (a package, or a module of continuous assignments).

A row whose point is reached fails the report, and so does a row that matches no point, so the list follows the RTL. Line numbers move when a file is edited, and the rows of that file must then be checked again.

Cover points
~~~~~~~~~~~~

The covergroups sit in the top-level testbench (``alf_tb_cov``). They are sampled from the scoreboard when a completion is published, from the host model when a parameter set is written, at every reset, and once per cycle from the ports between clock edges. Verilator's ``get_coverage()`` returns 0 and it ignores ``binsof``, so every cross is a plain cross, and the report reads the bins from the data file. A bin that cannot be hit by the specification is listed in the exclusion list with its reason.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Covergroup
     - Bins
     - Sampled
   * - ``cg_status``
     - Queue 0 to 3 crossed with status 0 to 12
     - Every published completion
   * - ``cg_kind``
     - Job kind (decode, combine, store, combine and store, encode) crossed with status 0 to 12
     - Every published completion whose descriptor was read
   * - ``cg_decode``
     - K class (128, 256 to 1,024, 1,152 to 4,096, 4,224 to 8,192) crossed with rate entry (0, 1, 2, 3, 4 to 7) and iterations used (1, 2 to 4, 5 to 16)
     - Every decoded completion (OK, CRC_FAIL, NO_CRC)
   * - ``cg_early_stop``
     - Iteration at which early termination stopped (2, 3, 4 to 6, 7 to 15), and stopped against ran to MAX_ITER
     - Every decoded completion with ET set
   * - ``cg_llr_fault``, ``cg_bit_fault``
     - Every input fault of the LLR source and of the bit-stream source, and none
     - Every completion of a job that passed its descriptor checks
   * - ``cg_rep``
     - Decode and encode crossed with REP 1 to 4
     - Every published completion of a decode job that decoded or of an encode job that ended OK
   * - ``cg_code``
     - CODE (binary, duo-binary) crossed with K class (128, 256 to 896, odd multiples of 128 from 1,152 to 3,968, which are the duo-binary blocks of 16 windows with 32 lanes, 8,192, and every other K) and rate entry (0, 1, 2, 3, 4 to 7)
     - Every published completion of a decode job that decoded or of an encode job that ended OK
   * - ``cg_harq_format``
     - HARQ path by formats: combining alone from 8-bit sums or 4-bit codes, storing alone in either format, the four pairs of source and destination format, and a source header of FORMAT 2 or 3 combined alone or with a store in either format. Also the format of a storing job that failed after its header check
     - Every published completion of a HARQ job that passed its descriptor checks, the path only when the job decoded or failed on a source of FORMAT 2 or 3
   * - ``cg_unknown_packet``
     - A packet with an unknown ID on the LLR stream and on the bit stream
     - Every such packet the sources send
   * - ``cg_axi_read``
     - Requester (descriptor reads, HARQ reads) crossed with AR held, read data gap inside a burst and error response
     - Every cycle
   * - ``cg_axi_write``
     - Requester (completion records, output writes, HARQ writes) crossed with AW held, W held and error response
     - Every cycle
   * - ``cg_stream``
     - LLR and bit request held, LLR and bit beat held by the block, gap inside an LLR or bit packet, coded beat held
     - Every cycle
   * - ``cg_pset_write``
     - Rewrite or invalidation of a set, crossed with whether a queued job names it
     - Every parameter-set write while jobs are queued
   * - ``cg_reset``
     - Scheduler, rate recovery, HARQ combiner, engine, output packer, encoder and register port busy as reset is asserted
     - Every reset

Last coverage results
~~~~~~~~~~~~~~~~~~~~~

``make coverage`` with the duo-binary mode, over the data of the unit tests, ``engine-test-32``, ``tb-test`` and ``tb-campaign``, passes with one listed gap. Every other RTL file meets both targets, the lowest at 96.6 % of lines (``alf_stream_match``) and 93.0 % of branches (``alf_rr_depunct``), and the quantize stage of the HARQ combiner (``alf_harq_quant``) is at 100 % of both. Of the 395 covergroup bins, 389 are hit and 6 are excluded, and 23 line and branch points are not reached and not excluded.

The lane package (``alf_lane_pkg``) holds functions that run in simulation since the duo-binary mode. Its constant functions of the trellis, path and distance tables are excluded, and all 12 of its remaining lines are reached. Four of its 10 branches are arms of ``step_metric`` and ``pair_spread`` that end in a ``return``, so the file shows 60 % of branches and is listed in ``dv/coverage/known_gaps.tsv`` until both functions return through a variable. The ``B_WAIT`` exclusions of ``alf_engine_ctrl`` hold in duo-binary mode as well, because a duo-binary block never has more windows than a binary block of the same K, so its D1 is no shorter. A file below the target passes the report only while it is listed with its reason in ``dv/coverage/known_gaps.tsv``, and a listed gap that closes fails the report until its row is removed.

The three files below were listed gaps before. Each branch that they did not reach is either counted now or ruled out by an assertion and excluded with it. The figures are after exclusions.

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 56

   * - File
     - Before
     - After
     - Change
   * - ``alf_engine_ctrl``
     - 98.3 % of lines, 88.9 % of branches
     - 100 %, 100 %
     - ``windows_of_k`` returns through a variable, so both of its arms are counted (the else arm by ``engine-test-32`` only, because with four lanes every K fills all windows). The wait for a busy check (``B_WAIT``) is excluded under ``a_check_in_half``. A check of K/128 beats is busy for at most K/128 + 6 cycles, and the D1 after it takes at least K/64 + 23 cycles with 32 lanes or fewer.
   * - ``alf_sched_engines``
     - 100 %, 88.9 %
     - 100 %, 100 %
     - The start and the failure report of a second entry that is already started are excluded under ``a_start_after_done``, ``a_start_marks_first`` and ``a_second_not_started``. An engine starts a block only after its last one is done, so only the first entry is ever started.
   * - ``alf_harq_rd``
     - 94.7 %, 87.0 %
     - 100 %, 100 %
     - The skip of a cancelled job that the fetcher has not taken is excluded under ``a_cancel_fetched``, with the matching target arm of ``alf_harq_comb``. A job is queued for its reads in the cycle it leaves for rate recovery, and the reads of every earlier job are requested or stopped before that job ends, so the fetcher takes a job at least one cycle before its end mark can cancel it.

Cost of the counters
~~~~~~~~~~~~~~~~~~~~

The figures below were taken on the shared 8-core machine under a load of 15 to 35, so they are rough.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - With counters
     - Without
   * - Reduced top-level build (``tb-build``), CPU time
     - 456 s
     - 175 s
   * - Top-level quick tests (``tb-test``), run time summed over the tests
     - 218 s
     - 128 s
   * - Unit testbench builds of ``make test``, wall time one after another
     - 1,944 s
     - 1,642 s
   * - Unit test runs of ``make test``, wall time
     - 87 s
     - 80 s
   * - ``make coverage`` on the data of ``make test`` (merge, annotation, report)
     - 7 s
     - not applicable

Encoder unit test
-----------------

``make -f dv/unit/enc/enc.mk enc-test`` drives ``alf_encoder`` through its ports with seeds 1 and 2. Every coded beat (data, valid-bit count, tag and TLAST) is compared with the reference model's encoder, every report with the expected status and with intake order, every request's ID and check word with its request number since reset, and the count of drained packets with the packets the source sent unmatched. The phases run in this order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Phase
     - What it does
   * - First cycle after reset
     - A K = 128 job is offered from reset on, so that it is present in the first cycle after reset. Every valid and ready output is checked low in reset and in that cycle, here and after the later reset.
   * - Throughput
     - Eight K = 8,192 jobs back to back at R = 1/3 and then at R = 8/9, with a full-rate source and no backpressure. The cycles between the last beats of blocks 3 to 8 are averaged, and the test fails above 364 cycles per block. The same runs at REP = 2 and 4 on the 1/3 masks fail above the coded beats of a block (384 and 768), because the coded stream bounds them.
   * - Full last beat
     - K = 8,192 and K = 1,024 at R = 1/3, 2/3 and 8/9, whose coded lengths are whole numbers of beats, first with ``m_tready`` always high and then with it low in 40% of cycles. Each block must end with exactly one TLAST beat that carries 128 bits (count 0).
   * - Timeout sweep
     - INPUT_TIMEOUT = 1, 2, 4 and 700. For each, K = 256 jobs whose first beat comes d cycles after the request's handshake, and jobs whose third beat comes d cycles after the second, with d from INPUT_TIMEOUT - 1 (at least 1) to INPUT_TIMEOUT + 2. At INPUT_TIMEOUT = 2 and 4 the first-beat delay is also filled by a packet of an unknown ID, which must not stop the timer. A job is good for d up to INPUT_TIMEOUT and fails with INPUT_TIMEOUT above it, its late packet drained. ``s_tready`` must stay high while no beat is offered.
   * - Residues
     - K = 128 to 768 (every K mod 7 from 1 to 6) at R = 1/3, 2/3 and 8/9, and K = 8,192, with random contention-free permutations
   * - Reference interleaver
     - P = 9, S = [3, 13, 27, 5] at K = 128, at the three reference rates
   * - Masks
     - Random masks with exactly one empty phase, and random masks under the rules of the algorithm specification
   * - Collision
     - Jobs whose permutation is not contention-free, between good jobs: ILV_COLLISION in order, no request and no coded beat
   * - Stall
     - A stall mid-packet shorter than INPUT_TIMEOUT (good), a longer one (INPUT_TIMEOUT, the rest drained as a new packet) and a TUSER change mid-packet (INPUT_SHORT, the rest drained)
   * - Protocol errors
     - A wrong check word and an unknown ID ahead of the right packet, a short packet, a long one, K/64 beats without TLAST followed by one more, and a skipped packet (INPUT_LABEL)
   * - End without TLAST and long packets
     - K/64 beats without TLAST followed by a beat of another ID (INPUT_SHORT), then long packets with and without TLAST at K = 384, 1,024 and 8,192. A monitor on the buffer write port checks in every phase that each write lands in a row below K/64 of its own job, and in this phase every job must write its last row.
   * - Random
     - 40 jobs of random K, rate and kind, with gaps on the bit stream and random backpressure on the request, coded and report channels
   * - REP 1 to 4
     - K = 128 and 8,192 on the 1/3 and 8/9 masks at every REP, with the coded stream held in 30% of cycles
   * - Last FIFO beats
     - For every REP, blocks whose last FIFO beat spreads over each possible number of port beats, partly filled or full, first with ``m_tready`` always high and then low in 40% of cycles
   * - Different REP back to back
     - Ten jobs of different REP behind a held coded stream, so that a buffer takes the next job while the beats of a job of another REP still wait in the FIFO, then 24 jobs of random REP with the coded stream held in 60% of cycles
   * - Long backpressure
     - K = 8,192 jobs at REP 3, 4, 1 and 2, with the coded stream held for 3,000 cycles twice while a beat waits, and no beat may leave meanwhile
   * - Random REP
     - 40 jobs at REP 1 to 4 with input faults, gaps on the bit stream and backpressure on the request, coded and report channels
   * - Reset
     - Reset while K = 8,192 blocks are loading, in pass 1 and in pass 2 with the coded stream held, then a new EPOCH and two jobs offered in the first cycle after reset
   * - Reset with a held packet of an earlier epoch
     - K = 128 jobs at R = 8/9 take the request number to a multiple of 256, and the packet of the next request (ID 0, K = 1,024 at R = 1/3) is held over a reset. The new EPOCH is the old one xor the high byte of that request's number, so under the former 8-bit check word the first request after reset would carry the same ID and word. Its job has the same K and rate. The held packet is sent first and must be drained and counted once, and the new job must encode its own bits

Engine unit test
----------------

``make -f dv/unit/engine/engine.mk engine-test`` drives ``alf_engine`` with four lanes through its loader, packer and status ports, and ``engine-test-32`` runs the same testbench with the shipped 32 lanes. The testbench plays the channel loader, with random gaps between rows, and the output packer, with ``res_ready`` and ``hd_ready`` low in 30 % of cycles. Every block is checked against the reference model in two ways. After each half-iteration, every extrinsic value written in it, and in D2 every hard decision, must equal the model stepped by one half-iteration. The result, the iterations used, every hard-decision beat and the final status must then equal the model's whole decode.

The testbench reads the step kind of each block from ``eng_remaining``, which must show the decode bound T(K, I) of the pair formula or of the triple formula in the cycle of ``eng_start`` or in the next one (Interface document, section Dispatch). The kind read must be the one that the engine takes. The define ``TB_ENGINE_TRIPLES`` names it. With 0, the default of this release, every block must report pairs, and with 1 every binary block whose N is a multiple of 8 must report triples. Every half-iteration must end within W + 24 cycles when the engine reports pairs and within S + 20 cycles when it reports triples, and every block within the T(K, I) that it reports. A half-iteration is counted from one start of the address generator to the next, or to ``eng_done`` for the last one, without the cycles in which the controller waits for a CRC check. The step kind, S and both bounds come from the model, and the testbench checks each of them against the formulas of the algorithm specification (section Radix-8 steps). At the end of the run the testbench prints the longest half-iteration for every code, window length N and step kind.

The radix-8 cases below run after the binary and duo-binary cases and the reset with two blocks loaded. Every permutation among them passes the mod-4 rule with P coprime with K.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - What it does
   * - Triple and pair blocks
     - With 32 lanes, two iterations without early termination at K = 128, 512, 1,024, 2,048, 4,096, 7,936 and 8,192, which are triple blocks (N = 32, 64, 128, 248 and 256), and at K = 1,152, 3,200 with P = 73 and 7,808 with P = 59, which are pair blocks (N = 36, 100 and 244). The rates are 1/3, 2/3 and 8/9, at Es/N0 from -3 to 7 dB, and K = 4,096 uses S = [16, 6, 31, 11]. The largest binary pair block is K = 7,808, because K = 8,064 is a multiple of 7 and is rejected. With four lanes every binary block is a triple block, and the case runs K = 128, 1,152 and 8,192. Every block must be bit-exact at every half-iteration.
   * - Early termination after iteration 2
     - K = 8,192 and 7,936 with a 24-bit CRC, early termination and at most 8 iterations, at the lowest Es/N0 (from 0 dB in steps of 0.25 dB) at which the model stops after iteration 2 with the CRC passing. The iterations used must equal the model's.
   * - Step kinds in turn
     - With 32 lanes, ten blocks with early termination in the order triple, triple, pair, pair, duo-binary, duo-binary, pair, triple, duo-binary and triple, so that every kind follows every kind. The first three payloads are each decoded twice in a row. The triple and duo-binary blocks have K = 1,024, the pair blocks K = 1,152, and one duo-binary block K = 1,152 on 16 windows.
   * - Reset in a triple block
     - A K = 8,192 block of three iterations is reset after a third of its decode bound, and the first row of the next K = 8,192 block is offered in the first cycle after reset, with no gap in its load. The abandoned block must give no result and the next one must be bit-exact.

Engine test results
~~~~~~~~~~~~~~~~~~~

In the last run, ``engine-test`` passed with 45 results and none failed in 91,343 cycles, and ``engine-test-32`` with 65 results and none failed in 25,683 cycles. Run one after the other on the shared machine, ``engine-test-32`` took 67 s against 46 s before the radix-8 cases, and ``engine-test`` 54 s against 38 s. The engine reported pairs for every block. With 32 lanes the longest half-iterations were these:

===============  ============  ==========================  =====================
N                Block kind    Longest half-iteration      Bound W + 24
===============  ============  ==========================  =====================
32               triple        39 cycles                   40 cycles
36               pair          41 cycles                   42 cycles
48               triple        47 cycles                   48 cycles
64               triple        55 cycles                   56 cycles
72 (duo-binary)  pair          59 cycles                   60 cycles
100              pair          73 cycles                   74 cycles
128              triple        87 cycles                   88 cycles
244              pair          145 cycles                  146 cycles
248              triple        147 cycles                  148 cycles
256              triple        151 cycles                  152 cycles
===============  ============  ==========================  =====================

The duo-binary blocks at N = 32, 248 and 256 took the same lengths as the binary ones. With four lanes the longest half-iteration at every N was also W + 23 cycles, from 39 at N = 32 to 1,047 at N = 2,048, and with eight lanes it was W + 23 up to 535 cycles at N = 1,024.

HARQ combiner unit test
-----------------------

``make -f dv/unit/harq/harq.mk harq-test`` drives ``alf_harq`` through its ports with seeds 1 and 2, behind the AXI master and a memory model with a 200-cycle read latency. The testbench plays the scheduler, rate recovery, the loader and the four packers. It writes each source buffer as an image in its format (random bytes, or random codes including 0b1000), and the model's whole HARQ job on that image gives the expected group values and the expected destination image in the job's HARQ_FMT. Every group is compared with those values, every handed-on job with its expected ``harq_count`` and ``harq_src_fmt``, and every report with the expected status. The destination header must hold VALID = 0 and FORMAT = HARQ_FMT when the end mark leaves. A good storing job must then get exactly one store outcome on its engine's port, with ``store_err`` set only for a poisoned destination line, and its destination lines are compared with the model's image when the outcome is taken, with no destination write of the job open. Like a packer, which takes an outcome with its result, the testbench takes an outcome only after the job's end mark has left. A monitor on the write client fails every cycle in which a sum burst has started and the combiner offers no data beat. An AXI monitor assigns each HARQ burst to its job. It fails a write that overlaps a read still open, and a read or write of a job that is open when the job's report leaves or is issued after it. The phases run in this order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Phase
     - What it does
   * - Directed
     - Every header case (good, VALID clear, another K, another PSET, read error, write error, FORMAT 2, FORMAT 3) for each combination of flags, failed end marks mid-job and before the packet, source read and destination write errors, input failures of jobs with a source read error or a destination write error (the input status is reported), a job without flags, one K = 8,192 job, and a combining job whose sums all lie outside -31..31, whose CLIP_COUNT must stay rate recovery's
   * - Failures before input
     - For each combination of flags, a HARQ job failed with INPUT_LABEL and one failed with INPUT_TIMEOUT before any group, each followed by a job without flags, then a good combining job. The failed jobs are reported by ``alf_harq`` with their input status, and the later jobs get their own source data.
   * - Formats and conversions
     - K = 1,024 combining and storing jobs for each pair of source and destination formats, a combine-only job from a 4-bit source, a store-only job to a 4-bit destination, K = 8,192 jobs from 4-bit to 8-bit and from 8-bit to 4-bit, and a K = 128 job in 4-bit buffers, back to back
   * - Back-to-back formats
     - 16 jobs of K = 128 to 512 with random flags and random formats, back to back, so that a job of one format follows a job of the other in the combine and quantize stages
   * - Source format 2 and 3
     - For FORMAT 2 and 3 in the source header, a combine-only job and a combining and storing job to a 4-bit destination, each of which must report HARQ_MISMATCH, and the second must still write its invalid header with FORMAT 1. Each pair is followed by a good job in 4-bit buffers.
   * - Bus errors in 4-bit buffers
     - K = 1,024 jobs with a poisoned line in the middle of a 4-bit source (combining and storing, and combine-only) or of a 4-bit destination (combining and storing, and store-only), then a good job. They must report BUS_ERROR, or carry ``store_err`` in their outcome, as in the 8-bit format.
   * - Half-used source beat drained
     - Four K = 8,192 jobs from a 4-bit source that fail in their input after 1, 3, 21 and 5 groups, an odd number of cycles, so the last source beat has had only its first half combined. Three of them also store. Each is followed by a good job from a 4-bit source, then a 4-bit job that fails before its packet and a good one. Each failed job must report with no read open and read at most 256 beats beyond the halves it combined, a half counting whole, and the next job must get its own source data, which fails if the drain leaves the half-used beat behind.
   * - Quantizer sweep
     - Two K = 1,408 jobs from an 8-bit source to a 4-bit destination with different COUNTs, in which the 16 values 16b to 16b+15 share the sum b - 127 for b from 0 to 254. Because the dither of 16 such values takes each of its 16 values once, every sum from -127 to 127 meets every dither value. The testbench marks each pair of sum and dither (from the model's dither) whose code matched the model, over every 4-bit destination of the run, and fails unless all 4,080 pairs are marked.
   * - Store to a source being read
     - A combine-only job reading buffer A, then a store-only job writing A. The memory applies writes at once and answers reads 200 cycles late, so the combining job passes only if its header read returns before the invalidating write is issued.
   * - Store beside a read of another buffer
     - A combine-only job, then a store-only job of other buffers. The invalidating header write must be issued less than 200 cycles after the header read, so it did not wait for that read.
   * - Failed jobs stop their source reads
     - Four K = 8,192 combining jobs that fail in their input after 4, 0, 1 and 20 groups, each followed by a good combining and storing job. Each failed job must read fewer than its 384 source beats, report with no read open, and leave the next job its own source data.
   * - Stalled input beside a storing job's write
     - A K = 8,192 combining and storing job whose groups stop for 3,000 cycles after group 61, then a store-only job. No sum burst may have a gap in its data, and every burst of the stalled job must be written.
   * - End marks held while sums are answered
     - Six K = 1,024 storing jobs, half of them also combining. The loader holds the last group of each for 400 cycles while its sum responses return, and at least one outcome must be offered before its end mark leaves.
   * - Full outcome queue
     - Six K = 1,024 storing jobs on engine 0 while its packer takes no outcome for 3,000 cycles. The fifth job's good end mark must wait for an outcome entry, and every outcome must then arrive.
   * - Input failures during slow write-back
     - Three K = 8,192 HARQ jobs that fail in their input after 40 to 60 groups, one of them with a poisoned destination line, with write responses at least 600 cycles late. Each must have written at least one sum burst and must report its input status with no source read or destination write open.
   * - Header reports under a held report port
     - Header failures of K = 128 jobs back to back (another K, VALID clear, another PSET) while the report port is ready in 5% of cycles, so that a header report meets a full report register, then a combining and storing job that fails in mid-packet and one more header failure
   * - Random
     - 40 jobs of random K, flags, formats, header case, input outcome and bus errors, with backpressure on every port and channel
   * - Full rate
     - Eight K = 8,192 combining and storing jobs back to back in 8-bit buffers, then eight in 4-bit buffers. The test fails at 768 cycles per job or more, with fewer than 13 read bursts in flight, when a job's sums do not take exactly one burst per 1 KB block they touch, or when a job does not read and write exactly its 3K/64 (8-bit) or 3K/128 (4-bit) data beats. In every phase, a HARQ write that crosses a 1 KB boundary fails the test.
   * - Pass-through rate
     - Eight K = 8,192 jobs without HARQ flags back to back. Their groups and end marks must all pass within one cycle each plus one cycle per job.
   * - Reset
     - Three resets in mid-job, each followed by jobs offered from the first cycle after reset

The CRC unit test (``make -f dv/unit/crc/crc.mk crc-test``) runs every case on a 64-bit and a 128-bit unit in turn and compares each result with a bit-serial register of its own. The cases are the CRC-16/CCITT-FALSE check value 0x29B1 with a right and a wrong CRC field, six random messages at every length from 0 to 24 with random polynomials, four runs of back-to-back messages whose next start falls in the cycle of the last beat, and a reset in mid-message followed by a set-up in the first cycle after reset. ``cfg_ready`` must rise within 80 cycles, each result must come at most 4 cycles after the last beat, and the unit not under test must give no result.

The output packer unit test (``make -f dv/unit/packer/packer.mk packer-test``) plays the engine and the store outcome port. It matches each report with its job by queue, reorder index and engine, because a storing job reports after its commit and later jobs can report before it. A write request offered without its data beat fails the test. A storing job with a failed outcome must report BUS_ERROR and write nothing, and every other storing job must commit its header, with FORMAT equal to the job's ``harq_fmt``, only after the responses of its own output writes. In its phase of 30 storing jobs back to back against 200-cycle write responses, at least one result must be taken while an earlier job waits for its commit.

The rate recovery unit test (``make -f dv/unit/rate_rec/rate_rec.mk rate-rec-test``) gives a quarter of its jobs a HARQ flag. It checks that a failed end mark carries the input status, that a good one carries status 0, and that only jobs without HARQ flags are reported. The ID and check word of every request are checked against the request's number since reset.

Its timeout sweep runs at INPUT_TIMEOUT = 1, 2 and 4 with K of 128 or 256 and no other traffic. The first beat of each job comes d cycles after the request's handshake, with d from INPUT_TIMEOUT - 1 (at least 1) to INPUT_TIMEOUT + 2. A job must be good for d up to INPUT_TIMEOUT and fail with INPUT_TIMEOUT above it, and its late packet must be drained.

Two timeout corners follow the sweep. At INPUT_TIMEOUT = 10 a good job is followed by a job whose packet never comes, and the loader holds the group output from the good job's last beat for 80 cycles, so the second job reaches its limit while no item can leave. At INPUT_TIMEOUT = 4 a job sees a drained packet of four beats in the four cycles after its request's handshake, so its limit falls on a drained beat. Both jobs must fail with INPUT_TIMEOUT, and the drained packet must be counted once.

Six directed phases of the stream matcher come next. The testbench counts the cycles with ``s_tready`` high in which it offers no beat, which are the counted cycles of the interface, and places its beats by that count.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Phase
     - What it does
   * - Timeout with held output
     - At INPUT_TIMEOUT = 1, 2, 3 and 7, a job of K up to 2,048 whose beats each follow INPUT_TIMEOUT - 1 counted cycles after the beat before, and a job in which one beat follows INPUT_TIMEOUT counted cycles. The loader holds the group output in 70% of cycles, so owed and new ready cycles without a beat meet, and the phase fails unless they meet at least once. The first job must be good, the second must fail with INPUT_TIMEOUT and the rest of its packet must be drained.
   * - Last counted cycle
     - At INPUT_TIMEOUT = 60, after a good job, the next request's first beat comes after INPUT_TIMEOUT - 1 counted cycles, once inside the head's packet (INPUT_SHORT) and once before it (INPUT_LABEL), and then after INPUT_TIMEOUT counted cycles (INPUT_TIMEOUT in both cases). The next job must be good every time.
   * - Timeout write
     - INPUT_TIMEOUT changes while a request without a packet is timed, with the new value in force from cycle w after the request's handshake and the first beat in cycle d: 20 to 40 at w = 20 (d = 21, 40 and 41) and at w = 21 (d = 21), 40 to 10 at w = 30 (d = 30 and 31), 40 to 25 at w = 10 (d = 25 and 26), and 40 to 1 at w = 39 (d = 40). The job must be good when no counted cycle before d reaches the value in force in it, and fail with INPUT_TIMEOUT otherwise, its late packet drained.
   * - Rest after INPUT_LONG
     - A packet that fails with INPUT_LONG and carries six more beats, then the next job's packet. At INPUT_TIMEOUT = 6, a packet with eight more beats, on whose sixth the next request, which has no packet, times out, and the job after it. Neither rest may count in DROP_COUNT, and the jobs after it must be good. A five-beat packet of an unknown ID must count once.
   * - Every LLR without TLAST
     - A job at R = 1/3, whose LLRs fill whole beats, sends every LLR without TLAST and then the next job's packet, or a TLAST beat with no TKEEP bit set. It must fail with INPUT_SHORT, and the next job must be good.
   * - Request ID reuse
     - A job times out without a packet, 255 good jobs follow, and the 256th takes its ID. Its packet is sent after the first job's packet, which carries the same ID and must be drained.

The run ends with a reset that holds a packet of an earlier epoch. K = 128 jobs at R = 8/9 take the request number to a multiple of 256, and the packet of the next request (ID 0, K = 1,024 at R = 2/3) is held over a reset. The new EPOCH is the old one xor the high byte of that request's number, so under the former 8-bit check word the first request after reset would carry the same ID and word. Its job has the same K and rate. The held packet is sent first and must be drained and counted once, and the new job must take its own packet.

The scheduler unit test (``make -f dv/unit/sched/sched.mk sched-test``) compares every completion record with the one it computes from the descriptor and its own order of the checks. Its case ``every descriptor check`` includes an encode descriptor with HARQ_FMT set, which must fail with DESC_INVALID, and decode descriptors with HARQ_FMT set with and without HARQ_STORE, which must pass. Every dispatched job must carry ``harq_fmt`` equal to HARQ_FMT and HARQ_STORE together and a clear ``harq_src_fmt``, and random HARQ descriptors set HARQ_FMT in half of the cases. Its case ``failed descriptors reported in dispatch cycle 2`` posts six descriptors that fail different checks, with no other report pending, and requires that the report of each is taken in the cycle that writes its reorder entry's descriptor fields. It then posts twelve failing descriptors among twelve good jobs and requires at least one such report. The case ``failed descriptors on a buffer being stored`` holds the report of a STORE job to one HARQ buffer for 3,000 cycles. Meanwhile another queue gets four descriptors that fail with K_INVALID or DESC_INVALID and name that buffer as HARQ_DST or HARQ_SRC, and behind them a good job that combines from it. Each failed descriptor must complete with its status within 200 cycles of its read data and never reach the job port, and the combining job must not be dispatched before the STORE report. The host register unit test (``make -f dv/unit/host/host.mk host-test``) checks in every cycle that the INPUT_TIMEOUT output changes only in the first cycle of the response to a write of the register, and its phase ``INPUT_TIMEOUT writes`` makes twelve such writes and one of 0, which must leave the output unchanged.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof task under ``dv/formal``, as many at a time as the machine has cores (``FORMAL_JOBS`` sets the number), and prints one line per task. A proof passes only when it is decided unbounded in prove mode. A failed or undecided proof, a time-out (600 s by default, ``FORMAL_TIMEOUT``) or a missing status fails the target. Each proof directory holds the proof file, a harness that drives the unit from free inputs under the stated assumptions and a property module. The property module is also bound into the unit's own testbench, so the same properties run as concurrent assertions in ``axi-test``, ``host-test``, ``sched-test``, ``harq-test``, ``rate-rec-test`` and ``enc-test``. The two data checks of ``write_order`` run only in the proof, because the data of the AXI unit test carries no client tag. Strengthening invariants that reach into the unit are kept in the harness or the property module, and no RTL file carries a proof assertion.

On the shared eight-core machine, ``make formal`` took between 95 seconds and 6 minutes with two jobs, depending on the load. The longest proof is the ``order`` task of ``sched_cpl``, at 70 to 300 seconds. After ``enc_table`` was added, ``FORMAL_JOBS=2 make formal`` passed all 25 tasks in 9 minutes 28 seconds (11 minutes of CPU time) under a load average of about 27, with ``enc_table`` at 36 seconds, and ``enc_table`` took 118 seconds when run alone. In the eight-core run of ``.ci/run`` on release 1.2, ``make formal`` decided all 26 tasks of the 8 proofs in 93 seconds.

Every proof starts in reset and lets reset return at any time. Interfaces are constrained only as the microarchitecture specification states: a sender holds valid and its payload until ready, and memory answers only requests that are in flight.

.. list-table::
   :header-rows: 1
   :widths: 18 42 22 18

   * - Proof
     - Properties
     - Size and assumptions
     - Engine
   * - ``sched_cpl``, task ``order``
     - Every reservation takes the free reorder entry at the tail of its queue. Records are picked in reservation order per queue, only for reported entries, and released in the same order. A completion event is published only for a queue with a reserved job, and never more than 16 per queue are pending, so each accepted descriptor gets exactly one event.
     - Shipped size (four queues of 16 entries, eight records). Reports name a reserved entry that is not yet done, reservations come with room and never in two cycles in a row, and write responses follow accepted record writes. Ring indices are left free.
     - smtbmc bitwuzla, induction depth 1
   * - ``sched_cpl``, task ``slots``
     - A record is never written to a completion slot that software has not consumed, and the ring occupancy plus the reserved jobs never exceed the ring.
     - As above, with the ring size held and CQ_CONS moving only over written records. The invariants of ``order`` are assumed, because that task proves them.
     - smtbmc bitwuzla, induction depth 1
   * - ``sched_progress``
     - A completion-queue head that is ready is picked within 11 cycles, counted over cycles in which the write request, write data and record queue do not stall. 11 is three queues ahead of it in the round robin at three cycles per record write (pick, request register, handshake), plus two cycles for a write already under way. A report offered on any port is taken within 7 cycles (the round robin over NUM_REP + 1 = 8 sources). Both bounds are tight: a bound one lower fails.
     - Shipped size, NUM_REP = 7, completion unit and report arbiter with free inputs
     - smtbmc yices, induction depth 2
   * - ``axi_master``, task ``ports``
     - AWVALID, WVALID and ARVALID are held with a stable payload until ready. Every burst has at most 16 beats, is 64-byte aligned and stays in one 4 KB page. Each read client has at most 16 bursts in flight at the port.
     - Two read and two write clients. Requests are aligned with 1 to 256 beats. R and B beats carry the ID of a burst in flight, and B follows the last W beat of its burst.
     - smtbmc yices, induction depth 2
   * - ``axi_master``, task ``write_order``
     - Write data leaves in the order of the write addresses: every W beat follows an AW, each burst has AWLEN + 1 beats with WLAST on the last, its beats come from the client that owns its ID, and every client's beats leave in the order the client gave them. At most 32 write bursts are in flight in the master, and each of them is counted exactly once: in the order queue, in the write data slice, at the memory or in the response register.
     - As above. Client data carries the client index and a beat count (six bits, modulo 64). One burst, picked freely, is followed from its address to its last beat.
     - smtbmc yices, induction depth 2
   * - ``harq_wr``
     - A header write is one beat at the address its request gave. Every sum write has 1 to 16 beats and lies inside the sums pushed for its job, from the job's sum address to that address plus 64 bytes times the sums pushed since the job started, so a job writes nothing outside its destination buffer, and never its source buffer while the two buffers are apart. ``pending`` is high while any sum write is loaded or waits for its response, and every sum response belongs to a loaded sum write. The end mark of a storing job waits for ``pending`` to fall, so it leaves, and the output packer writes the valid header, only after every data response of the job.
     - The HARQ write path alone, shipped widths, at most 384 sums per job. The combine stage holds the sum address for a job, pushes only with room, and starts a job only when the buffer is idle and no sum write is pending. Write responses follow accepted requests.
     - smtbmc yices, induction depth 2
   * - ``stream_match``, task ``progress``
     - While a request is open and ``run`` is high, the matcher offers an item or takes an excused beat of a late packet at least once in every INPUT_TIMEOUT + 1 cycles. The bound is tight: one cycle less fails. The property bounds the count by the largest INPUT_TIMEOUT since the count started, which is the held value in the proof, and which keeps it true in ``rate-rec-test`` when a value is lowered below a count already reached. The same property runs on both streams in ``rate-rec-test`` and ``enc-test``.
     - The common matcher with two request entries, four kept entries, two items per beat and 4-bit lengths. INPUT_TIMEOUT from 1 to 6 and held, EPOCH held, jobs only with room, each length given once after its job, free stream traffic and free ``run``. The kept entries are left free, because an excused beat counts like a beat of the head's packet.
     - abc pdr
   * - ``stream_match``, task ``late``
     - The properties of the late-packet table given in the Microarchitecture document, section Late packets: no TUSER is kept twice, an entry is written exactly when a request fails with INPUT_TIMEOUT or INPUT_LABEL, a late packet excuses at most its planned length, and a beat that matches an outstanding request is never taken as late.
     - As for ``progress``, with the kept entries in the proof
     - smtbmc yices, induction depth 3
   * - ``host_regs``
     - BVALID and RVALID are held with a stable response until ready. Each write response follows exactly one address and one data handshake, and each read response one address handshake. A complete request is answered within one cycle.
     - Reduced configuration, free register traffic and events
     - smtbmc yices, induction depth 2
   * - ``enc_table``
     - The bit-stream matcher is offered a job only while one of its three table entries is free (``a_table_bound``). A failure report and a release from pass 2 name a buffer that is busy and not yet released (``a_fail_held``, ``a_release_held``). The induction rests on the ownership of the input buffers, in which every busy buffer has exactly one holder and a free buffer none. A holder is a request in the table, the retired request that is freed in the cycle, an entry of the pass 1 or pass 2 queue, pass 1 with its read pipeline and done register, pass 2 with its release pipeline, or the released state that waits for the end of setup. Further invariants keep the table pointers, the captured beats and the owed idle cycle of the matcher in order, and tie a last beat in the load stage to the good request that has just retired.
     - The whole encoder at the shipped size (K up to 8,192, three buffers), with nothing cut or abstracted. Every input is free, K included, and only the start in reset is assumed.
     - smtbmc yices, induction depth 1

The following are not covered by these proofs:

* the completion record contents, which come from the entry and result RAMs, and the record address, which are checked by ``sched-test`` and the top-level scoreboard. The proof of ``sched_cpl`` assumes that a report and the descriptor fields never reach one entry in the same cycle, which the assertion ``a_fields_before_report`` checks in every simulation;
* read data routing, error responses and the response order of write requests in the AXI master, and backpressure on R and B;
* the register contents and the address decode of the host registers;
* a scheduler head that waits because the write channel or the record queue stalls, and the dispatch, fetch and check stages of the scheduler;
* the valid header write itself, which the output packer issues after the end mark, and the header and source reads of the HARQ combiner;
* the stream matchers' item contents, lengths and statuses, which ``rate-rec-test`` and ``enc-test`` check against the model, and progress while the LLR matcher's job or report output is held;
* the contents of the encoder's input buffers, the order of its coded blocks and its completion table, which ``enc-test`` checks against the model;
* any size other than the one stated, except where the size is the shipped one.

Lane step unit test
-------------------

``make -f dv/unit/lane/lane.mk lane-step-test`` drives ``alf_siso_lane`` with recursions of triples, pairs and singles and compares every output with the radix-8 step functions of the reference model (``alf_dpi_step_fwd``, ``alf_dpi_step_bwd``, ``alf_dpi_step_llr`` and ``alf_dpi_ext_value``), and every duo-binary couple with the duo-binary functions. It runs on seed 1, and ``LANE_SEED`` selects another. Each metric that the lane shows is compared with the model's as differences to state 0: the input metric of every step LANE_MET_LAT cycles after the step, and the metric after the last step while the lane holds it. Each emit step must raise ``out_valid`` exactly LANE_EXT_LAT cycles later with the extrinsic value and decision of each of its trellis steps and zeros above its length, and ``out_valid`` must stay low in every other cycle. The peer vector of an emit step is the metric that the other recursion showed for the same offsets, as the engine hands it back, except in the crossed runs of the duo-binary phase. Inputs stay within the ranges that the lane asserts, start vectors are zero or settled (spread up to 567 in binary mode and 756 in duo-binary mode), and the extrinsic scale runs through 0, 5, 8 and 15. The phases run in this order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Phase
     - What it does
   * - Mixed kinds
     - 240 runs of one to three binary windows back to back. Each window is a random sequence of triples, pairs and singles, some with warm-up steps at both ends. Both recursions take their storing part from the same cycle and their emitting part after at least one idle cycle, with random idle cycles in either recursion.
   * - Triple partition
     - Windows of N = 32 and 64 cut by the partition rule of a triple block, run forward from -16 and backward from N+16 as the engine runs them, with the forward recursion emitting from N/2 up and the backward one below N/2. The step count of each recursion must equal ``alf_dpi_triple_steps`` and S = 18 + 2*ceil((N/2 - 16)/3).
   * - Saturated and ties
     - Windows of triples only, pairs only, singles only and mixed kinds with all-saturated inputs (Lu of magnitude 158, lp and ls of magnitude 31) whose signs alternate from one trellis step to the next, with saturated inputs of random signs, with values from -2 to 2, and with all inputs and start vectors zero, so that many candidates and LLRs tie.
   * - Duo-binary
     - 60 crossed runs, each a duo-binary recursion in one direction against a binary recursion of mixed kinds in the other. Both share ``code_duo``, so they take turns at random, one step per cycle. Their emit steps take the model's vectors as peers, because the other recursion of their windows never runs. Then 40 runs of three windows in which binary and duo-binary windows follow each other.
   * - Masked candidates
     - Both ``alf_acs_r8`` units alone, loaded with a settled vector and stepped once with the paths of a pair, a single or a triple. Each candidate outside the step's paths holds the largest path metric (1,023), and each new metric must be the maximum over the valid candidates of the model's path metrics (``alf_dpi_step_path_metric``). In half of the cases the start vector lies within 0 to 567 and every valid path metric is moved by one constant down to the bottom of the step's range (-189 per trellis step), so that every valid candidate lies below every masked one. In a fifth of the cases load and step are then asserted together, and the load must win.
   * - Reset
     - 30 windows cut by a reset at a random cycle, each followed by a new window whose first steps are presented in the first cycle after reset. Nothing presented before a reset may come out after it, and ``out_valid`` must be low during reset.

Each phase prints its windows, its steps of each kind, its emit steps, its zero LLRs and its checks passed and failed. The first failed checks print the window with its steps, kinds, inputs and start vectors.

On the radix-8 lane, seed 1 passed with 135,593 checks and none failed in 27,296 cycles, and seeds 2 to 8 passed as well. The build takes about 2 minutes on two jobs and the run about 2 seconds.

Gate-level checks of the lane
-----------------------------

The lane is the one unit whose netlist is checked against its RTL. The checks read the netlists that ``make pnr PNR_UNITS=lane`` leaves in ``build/pnr/lane/results/asap7/alf_lane/base``, take the cell functions from the slow-corner Liberty files of the ASAP7 platform under ``FLOW_HOME``, and are not part of ``make ci``. A missing netlist, Liberty file or cell model fails the target. ``LANE_NETLIST`` and ``LANE_SYNTH_NETLIST`` name other netlists, for example the synthesized netlist of ``make synth SYNTH_UNITS=lane``.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Target
     - What it checks
     - Netlist
   * - ``make lane-lec``
     - Sequential equivalence of the synthesized netlist and the RTL, described below
     - ``1_2_yosys.v``, or ``LANE_SYNTH_NETLIST``
   * - ``make lane-gate``
     - The lane unit test (``alf_lane_tb`` with the C model) on the netlist instead of the RTL. Yosys flattens the netlist onto the cell functions without the tap, filler and decap cells, and Verilator builds it with unique random initial values. The target fails unless the summary line shows no failed check.
     - ``6_final.v`` when detailed route has written it after the last synthesis, else ``1_2_yosys.v``, or ``LANE_NETLIST``. The netlist used is printed.
   * - ``make lane-gate-xstart``
     - The four-state start check below, on the netlist with the platform's cell models (``*_RVT_*.v`` and ``empty.v``) in Icarus
     - As ``make lane-gate``

Equivalence
~~~~~~~~~~~

``make lane-lec`` proves that the synthesized netlist and the RTL give the same value on every output port in every cycle, for every input sequence, when both start from reset. Yosys places each side in the harness ``alf_lane_lec``, elaborates the RTL with the slang frontend, flattens the netlist onto the Liberty cell functions and builds a miter that compares all outputs. Every flip-flop of the miter starts at zero and the harness holds the lane in reset in the first cycle, because the netlist keeps some reset flip-flops inverted (``DFFASRHQNx1`` stores QN), so a zero initial value alone would not be the same state on both sides. Registers without reset therefore start equal on both sides. Asynchronous reset is modelled as synchronous, which changes nothing at the clock edges where the outputs are compared.

ABC proves the miter in two steps. Register correspondence (``scorr``) finds candidate pairs of equal signals by simulation from the initial state and proves them by induction over one cycle, with a limit of 100,000 conflicts per SAT call (``LEC_CONFLICTS``). A candidate whose call reaches the limit is dropped, which can only weaken the result and never makes it wrong. Merging the proved pairs reduces the miter, and ``dprove`` (bounded model checking, induction and interpolation) then proves its output constant. The target passes only when ABC reports status 1. A counterexample, an undecided proof, a time-out (1,800 s, ``LEC_TIMEOUT``) or a missing status fails it. The log is ``build/lane_gate/lec/abc.log``.

The proof takes the Liberty cell functions as correct and says nothing about timing. It also does not cover the concurrent assertions of the RTL, which the harness removes, or a start from different values of the registers without reset, which no output shows before a valid step has written them.

Start from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``make lane-xstart`` starts the lane from unknown state in four-state simulation. Icarus cannot read the packages of the RTL, so Yosys elaborates the lane and writes it as plain Verilog, with every register a ``reg`` without initial value. The testbench ``alf_lane_xstart_tb`` holds every input unknown while reset is asserted for four cycles, releases reset between clock edges and then runs 3,000 cycles of windows of random length on both recursions. It drives the data inputs unknown in every cycle without a valid step. It fails if an output valid is unknown or high in reset, unknown at any time after reset, if an extrinsic value or hard decision is unknown while its valid is high, or if a metric output is unknown from the third cycle after the first window start. ``make lane-gate-xstart`` runs the same testbench on the netlist.

Icarus resolves an unknown select of a ``? :`` to unknown wherever the two values differ, and Yosys writes every ``if`` of the RTL as such a select, so the check is more pessimistic than the RTL source in a simulator. A lane whose output valid pipeline lost its reset fails the check with 16 unknown valids after reset.

Gate-level checks of the top
----------------------------

The reduced top (``alf_top_small``, one engine of four lanes, largest K 8,192) is checked as one flat netlist. Yosys synthesizes it with ``syn/gate/gate.ys`` onto the slow-corner RVT cells of the ASAP7 platform under ``FLOW_HOME``, with ``ALF_RAM_MACROS`` defined, so every array of more than 4,096 bits is a RAM macro and stays a box in the netlist, while the smaller arrays become flip-flops. Both simulations take the macros from the models in ``dv/ram``. The netlist is written to ``build/gate``, is never committed, and is made again when an RTL file or the script changes. Neither target is part of ``make ci``, and a missing Liberty file or cell model fails them.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - What it checks
   * - ``make top-gate``
     - The quick test ``gate`` of the top-level testbench (section Tests) on the netlist. Yosys flattens the netlist onto the cell functions of the Liberty files, with the macros kept as boxes, and writes it as one module. The wrapper ``alf_top`` in ``dv/gate`` takes the place of the RTL top under ``alf_tb_top``, with the netlist's ports connected by name. Verilator builds it with ``--x-initial unique --x-assign unique`` and without its data-flow optimization (``-fno-dfg``), and the test runs with ``+verilator+rand+reset+2`` on seed 1 (``GATE_SEED``). The target fails unless the summary line shows no failed check.
   * - ``make top-gate-xstart``
     - The four-state start below, on the netlist with the platform's cell models (``*_RVT_*.v`` and ``empty.v``) in Icarus

Start from unknown state of the top
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``alf_top_xstart_tb`` is plain Verilog, with no package and no class, and instantiates the netlist directly. Every flip-flop and every macro word starts unknown, and neither the netlist nor the models hold an initial value. With ``ALF_RAM_UNKNOWN`` defined, a macro model returns unknown read data in every cycle in which the macro's own is undefined, where the other runs show random bits.

The harness holds every input unknown while reset is asserted for eight cycles. It then drives the valid inputs low, the ready inputs high and every payload unknown, and releases reset between clock edges. From the first rising edge after that, it checks in every cycle that every output port is known, the valid, ready and interrupt outputs as well as every payload, whether or not its valid is high. After 200 idle cycles it reads ID, CONFIG, IRQ_STATUS, DQ_SIZE of queue 1 and EPOCH, writes EPOCH and reads it back. Each read must return known data equal to the reset or written value, with an OKAY response. The block then stays idle until 400 cycles after reset. The target fails unless the summary line shows no failed check.

Mutants
-------

The mutant run measures whether the unit tests notice a fault in the RTL. Each row of the mutant table (``dv/mutants/mutants.tsv``) is a deliberate one-line test bug: a file and line, the old and the new text of that line, and the ``make test`` target that must catch it. ``make mutants`` copies the sources once per row, applies the fault to the copy and runs that target there. The product sources are never changed.

A mutant is killed when its test reports a failed check, a concurrent assertion fires or the testbench's cycle watchdog expires. It survives when the test passes. A build error or the wall-clock limit of 1,800 seconds gives no verdict, which fails the run like a survivor.

Drawing rows
~~~~~~~~~~~~

``dv/mutants/draw.sh COUNT SEED [PATH_REGEX]`` appends COUNT rows drawn from the files that match PATH_REGEX. It lists the logic lines of every file in the RTL file lists, leaving out declarations, comments, reset branches and the assertion blocks. A line that names a state, a handshake, a counter or a pointer counts as control logic, and every other line as data path. Both lists are shuffled with SEED. By default half of the rows are taken from the control lines and the rest from the data-path lines (a fourth argument sets the number of control rows), and a short list is made up from the control lines. The fault of a line is the first operator of this fixed list that the line holds.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Old text
     - New text
   * - ``==``, ``!=``
     - ``!=``, ``==``
   * - ``&&``, ``||``
     - ``||``, ``&&``
   * - ``>=``, ``<``, ``>``
     - ``>``, ``<=``, ``>=``
   * - ``+``, ``-``
     - ``-``, ``+``
   * - ``1'b1``, ``1'b0``
     - ``1'b0``, ``1'b1``
   * - ``&``, ``|``
     - ``|``, ``&``
   * - ``!``, ``~``
     - removed

The table follows these rules:

- New rows are committed to the table before any of them is run.
- Later draws only add rows, numbered after the highest ID.
- A row leaves the table only when its fault does not build or its line is gone. It moves to ``dv/mutants/dropped.tsv`` with its reason, and its ID is never used again. A row whose line has moved is applied at the one line that still holds its old text. When the old text occurs more than once in its file, the line number of the row is updated to the line that holds the same statement.
- Every row names a target of ``make test``, normally the unit test of the file it changes.
- A survivor gets a new check in its unit's testbench. The design is never weakened so that a fault is caught.
- A survivor that cannot change any output is proven equivalent with eqy by ``dv/mutants/prove.sh ID`` and waived in ``dv/mutants/waived.tsv`` with its proof. At most two rows are waived. Both waivers are taken, so a later survivor that is proven equivalent is listed in ``dv/mutants/survivors.tsv`` and in the known issues instead.

Cost of a run
~~~~~~~~~~~~~

Most of the time of one mutant goes into building its testbench, so the mutant run reuses the objects of ``make test`` and stops early. It checks nothing less:

- Every testbench is verilated with ``--output-split 6000 --output-groups 0`` (``TB_SPLIT`` in ``dv/verilator.mk``), so its C++ comes in pieces of about 6,000 statements that are compiled one by one. The pieces that run once are compiled at ``-O0`` (``TB_OPT``), because gcc spent over 8 minutes of CPU time at ``-O1`` on the largest group of them in the reduced top-level build.
- Every compile goes through ccache (``OBJCACHE``), whose cache is ``build/ccache``. The base folder is the clone, so a piece that a mutant copy leaves unchanged has the same key as in ``make test`` and is taken from the cache. A piece is reused only when the compiler, its options, the piece and every header it reads are identical, so a changed line is always compiled again.
- ``run_one.sh`` builds each copy with exactly the options of ``make test``, coverage counters included, so only the pieces that hold the changed line are compiled. A copy is therefore built in seconds after ``make test`` has run.
- Only the Makefile, ``rtl/``, ``dv/`` and ``sw/`` are copied, and ``run_one.sh`` deletes the copy's build folder as soon as the verdict is known, keeping its log and its changed sources. The build of one copy of the AXI master's test holds about 200 MB, and with every copy of the 93 rows kept to the end of the run, the mutant step once stopped on a full disk: 19 rows ended with write errors and no verdict.
- The testbench gets ``+stop_on_fail`` and ends at its first failed check, and the run is stopped at the first verdict, so later seeds and configurations are not run once the mutant is killed.
- Every unit testbench has a cycle watchdog of about four times the length of its longest seed, so a hung mutant is killed early. Each run prints its length against the watchdog (``run length: N cycles of M allowed``). When a test grows past a quarter of its watchdog, the watchdog is raised with it.
- The listed and waived survivors are started first, because they run their whole test, and then the mutants of the longest tests.

.. list-table::
   :header-rows: 1
   :widths: 30 25 25 20

   * - Unit test
     - Longest run (cycles)
     - Watchdog (cycles)
     - Ratio
   * - ``axi-test``
     - 73,041
     - 300,000
     - 4.1
   * - ``crc-test``
     - 35,299
     - 140,000
     - 4.0
   * - ``enc-test``
     - 86,288
     - 400,000
     - 4.6
   * - ``engine-test``
     - 91,343
     - 370,000
     - 4.1
   * - ``harq-test``
     - 44,747
     - 180,000
     - 4.0
   * - ``host-test``
     - 295,066
     - 1,200,000
     - 4.1
   * - ``ilv-test``
     - 40,982
     - 165,000
     - 4.0
   * - ``lane-test``
     - 31,597
     - 100,000
     - 3.2
   * - ``lane-step-test``
     - 27,948
     - 110,000
     - 3.9
   * - ``loader-test``
     - 5,262
     - 20,000
     - 3.8
   * - ``packer-test``
     - 28,191
     - 120,000
     - 4.3
   * - ``rate-rec-test``
     - 16,609
     - 68,000
     - 4.1
   * - ``sched-test``, shipped configuration
     - 190,929
     - 700,000
     - 3.7
   * - ``sched-test``, reduced configuration
     - 675,885
     - 2,000,000
     - 3.0

The lengths of ``enc-test``, ``engine-test``, ``ilv-test``, ``lane-test``, ``loader-test`` and ``sched-test`` are those of the tests with their duo-binary cases, and the others are from before the duo-binary mode. The duo-binary cases took ``engine-test`` and ``ilv-test`` past a quarter of their watchdogs, which were raised with them to 270,000 and 165,000 cycles. The radix-8 cases then took ``engine-test`` from 66,434 to 91,343 cycles, and its watchdog was raised to 370,000 cycles. A row of ``engine-test`` that ends on the watchdog (M05) ran 100,000 cycles in 74 s under an earlier watchdog, so with the present one such a row takes about 270 s.

The table below gives the wall-clock time of one mutant per test in the old flow (``-O0`` builds without counters, runtime objects kept after the first build of a test) and in the present one. The old times were taken with ``MUTANT_JOBS=1`` on one core of the shared 8-core machine under a load average of about 17, and with a cold start, as a clean clone has. The 13 rows took 977 s and 13.3 minutes of CPU time (user and system, with every child process). The new times are those of the same rows in the two-core run of ``.ci/run`` given in section Results, two at a time, after ``make test`` had filled the cache.

.. list-table::
   :header-rows: 1
   :widths: 15 35 25 25

   * - Row
     - Test
     - Old flow
     - Present flow
   * - M03
     - ``host-test``
     - 48 s
     - 10 s
   * - M04
     - ``engine-test``
     - 44 s
     - 15 s
   * - M06
     - ``sched-test``
     - 81 s
     - 15 s
   * - M09
     - ``axi-test``
     - 47 s
     - 19 s
   * - M17
     - ``ilv-test``
     - 62 s
     - 13 s
   * - M20
     - ``crc-test``
     - 41 s
     - 6 s
   * - M21
     - ``loader-test``
     - 61 s
     - 9 s
   * - M31
     - ``harq-test``
     - 92 s
     - 16 s
   * - M36
     - ``enc-test``
     - 72 s
     - 21 s
   * - M41
     - ``packer-test``
     - 51 s
     - 8 s
   * - M59
     - ``rate-rec-test``
     - 108 s
     - 22 s
   * - M65
     - ``lane-test``
     - 41 s
     - 15 s
   * - M69
     - ``engine-test-32``
     - 214 s
     - 68 s

Results
~~~~~~~

In the run of ``.ci/run`` on a clean clone pinned to two cores (6 and 7) of the shared machine, ``make mutants`` ran all 83 rows with ``MUTANT_JOBS=2`` in 1,017 s, with 79 killed, M49 and M56 waived and M62 and M94 listed. The four survivors ran their whole tests first, in 16 to 30 s each. Most rows took 6 to 25 s. The longest were M88 (``rate-rec-test``, 305 s), M85 (``harq-test``, 199 s), three ``engine-test`` rows that end on the watchdog of the unoptimized engine build (85 to 118 s) and M69 (``engine-test-32``, 68 s). Over the whole run, ccache answered 5,754 compiles and compiled 2,604. The same table took about 85 minutes of CPU time in the old flow (61 s per row from the 13 rows above), or about 42 minutes on two cores. In the two-core run of release 1.2 with the copies' builds deleted after each verdict, ``make mutants`` ran all 93 rows in 738 s, with 89 killed, M49 and M56 waived and M62 and M94 listed.

In the eight-core run of ``.ci/run`` on release 1.2, ``make mutants`` ran all 93 rows, M102 to M111 included, in 324 s, with 89 killed, M49 and M56 waived and M62 and M94 listed.

Every row is killed except those below. M64 and the first M71 left the table because their faults do not build, and ``dv/mutants/dropped.tsv`` keeps them with that reason. M72 was drawn in their place and is killed by ``lane-test`` (34 seconds).

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Row
     - Verdict
     - Reason
   * - M49
     - Survives, waived
     - Proven equivalent with eqy at 4 and 32 lanes in both directions, inside the input ranges that the bank network asserts.
   * - M56
     - Survives, waived
     - The fault changes the multiple-of-7 check only for K of 32,768 and above, which fails the upper bound of the same K_INVALID check anyway. Proven equivalent with eqy at the shipped configuration in 6 minutes 18 seconds, and again on the scheduler with its dispatch-stage HARQ add in 4 minutes 49 seconds.

M48 loads the DROP_COUNT shadow on every register read except DROP_COUNT_LO, so it changes a read only once the high word moves. ``host-test`` preloads the counter's low word near its wrap through the hierarchy, drains packets across 2^32 and reads other registers between the two words, and it kills M48 (``dv/mutants/run.sh M48``, 72 seconds). A row listed in ``dv/mutants/survivors.tsv`` is reported by the run without failing it, and a listed row that is killed fails the run until its listing is removed.

Rows whose lines went with later changes left the table for ``dv/mutants/dropped.tsv`` with their reason (M01, M02, M10, M13, M19, M25, M29, M35, M38, M39, M40, M57, M58, M63, M72, M78 and M81), and so did M79 and M80, whose faults do not build. Rows M73 to M78 and M81 to M84 were drawn afterwards in the stream matcher, the lane and the output packer. Only two rows may be waived, and both places are taken.

Five former survivors were settled as follows, each run alone with ``dv/mutants/run.sh ID`` or ``dv/mutants/prove.sh ID``:

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Row
     - Verdict
     - Reason
   * - M53
     - Killed by ``loader-test`` (48 s)
     - The fault sets the reset value of the loader map's done flag. Under legal input it changes no port of the loader, because a buffer fills only after its map has started, which clears the flag. The assertion ``a_reset_idle`` of the map requires every map to leave reset idle and not done, and fires at the first reset of the test.
   * - M56
     - Waived
     - See above. The eqy proof keeps each wide register array of the fetch stage in one partition, which brings the 1,706 partitions of the earlier, unfinished run down to 260.
   * - M62
     - Survives, listed
     - The fault clamps a sum equal to the negative limit to the same value. Proven equivalent with eqy in 2 minutes 23 seconds, and again in 3 minutes 15 seconds on the combiner with its input slice parts, with each wide value array of the combine stage in one partition (62 partitions instead of 3,626). Both waivers are taken, so the row stays in the table as a listed survivor (``dv/mutants/survivors.tsv``). M85 was drawn afterwards from the HARQ data-path lines (``dv/mutants/draw.sh 1 85 rtl/harq/ 0``). It moves the value index of the groups sent to the loader and is killed by ``harq-test`` (129 s).
   * - M66
     - Killed by ``enc-test`` (62 s)
     - The fault leaves the puncturing phase at the period instead of 0. The keep masks repeat with the period, so no coded bit changes. The assertion ``a_phase_range`` of pass 2 requires the phase to stay below the period while a block is encoded, and fires as soon as the faulty phase reaches the period.
   * - M69
     - Killed by ``engine-test-32`` (225 s)
     - The fault stops zeroing lane M of the channel rows given to the lanes in a block of M windows. Lane M is idle then, so its outputs are masked and no decoded bit changes, and ``engine-test`` with four lanes never has an idle lane. The Microarchitecture document states that idle lanes take zero items in every cycle, so their inputs never toggle. The assertion ``a_idle_lanes_zero`` of the channel buffers checks that at the lane stage, and fires in the first short block of ``engine-test-32``, whose blocks of 128 to 640 bits leave lanes idle.

Rows M102 to M106 were drawn on the lines that the 4-bit HARQ format added or changed, with ``DRAW_SINCE`` set to the commit of its specification: four in the HARQ combiner (``dv/mutants/draw.sh 4 1221 rtl/harq/``) and one in the descriptor checker (``dv/mutants/draw.sh 1 1221 rtl/sched/``). Each was run with ``dv/mutants/run_one.sh ID``, two side by side, and every one is killed.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - Verdict
     - Fault and the check that catches it
   * - M102
     - Killed by ``harq-test`` (59 s)
     - The header check takes an equal K for a mismatch, and the first combining job is handed on with the wrong tag and COUNT.
   * - M103
     - Killed by ``harq-test`` (73 s)
     - Every step consumes a source beat, also for a job that does not combine, and ``a_src_bound`` fires.
   * - M104
     - Killed by ``harq-test`` (81 s)
     - Every combining job reads its source as 4-bit codes, and ``a_codes_copies`` fires.
   * - M105
     - Killed by ``harq-test`` (84 s)
     - The shift of the gap positions is wrong, and 24 lines of a 4-bit destination in the formats phase differ from the model.
   * - M106
     - Killed by ``sched-test`` (59 s)
     - A job carries ``harq_fmt`` when it sets HARQ_FMT or HARQ_STORE instead of both, and case ``every descriptor check`` finds the job fields wrong.

Rows M107 to M111 were drawn on the lines that zero the payloads of the AXI write data channel, the input request channels and the coded stream while their valid is low (``DRAW_SINCE`` set to the commit of the compressed HARQ specification, ``dv/mutants/draw.sh 5 1221`` over the AXI master, the stream matcher and the coded-stream repeater). The draw took one row from the AXI master and four from the repeater. Each was run with ``dv/mutants/run_one.sh ID``, five side by side, and every one is killed.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - Verdict
     - Fault and the check that catches it
   * - M107
     - Killed by ``axi-test`` (44 s)
     - WLAST is driven while WVALID is low, and ``a_w_idle_zero`` fires.
   * - M108
     - Killed by ``enc-test`` (99 s)
     - A wiring is selected at every phase but its own, and the first port beat differs from the model.
   * - M109
     - Killed by ``enc-test`` (100 s)
     - TLAST is driven while the queue is empty, and ``a_idle_zero`` fires.
   * - M110
     - Killed by ``enc-test`` (98 s)
     - The wiring of every other REP is selected, and the first port beat differs from the model.
   * - M111
     - Killed by ``enc-test`` (101 s)
     - The count of a last beat is driven while the queue is empty, and ``a_idle_zero`` fires.

Rows M112 to M141 were drawn on the lines that the duo-binary mode added or changed, with ``DRAW_SINCE`` set to the last commit before its specification. The header stage of the HARQ combiner had only two changed lines that mutate, so two more rows were drawn from the whole file. The bank network changed only its element width, so its rows were drawn from the whole file. Run in this order on the table before them, these commands give exactly rows M112 to M141::

   DRAW_SINCE=fd66d0b dv/mutants/draw.sh 4 11 rtl/lane/
   DRAW_SINCE=fd66d0b dv/mutants/draw.sh 4 12 rtl/ilv/alf_ilv_agen.sv
   DRAW_SINCE=fd66d0b dv/mutants/draw.sh 4 13 rtl/enc/
   DRAW_SINCE=fd66d0b dv/mutants/draw.sh 4 14 rtl/harq/alf_harq_hdr.sv
   DRAW_SINCE=fd66d0b dv/mutants/draw.sh 4 15 rtl/sched/
   DRAW_SINCE=fd66d0b dv/mutants/draw.sh 4 16 rtl/engine/alf_engine
   DRAW_SINCE=fd66d0b dv/mutants/draw.sh 2 17 rtl/front/alf_chan_loader.sv
   dv/mutants/draw.sh 4 18 rtl/ilv/alf_bank_net.sv
   dv/mutants/draw.sh 2 19 rtl/harq/alf_harq_hdr.sv

The duo-binary changes moved or removed lines of older rows. M29 (the tracker phase of the address generator is now a 2-bit count) and M78 and M81 (the LLR maxima of the lane were rewritten) left the table with their lines. The line numbers of M17, M36, M37, M65, M66, M67, M68, M77, M82, M83, M94, M96, M97 and M98 were updated. M82, M83 and M98 needed it, because their old text occurs twice in the file. The lines of M04, M05, M06, M21, M22, M23, M30, M41, M84, M99, M100, M101 and M102 moved too, and ``apply.sh`` follows them by their text, as it does for the rows that moved earlier.

The 30 new rows and the 27 moved rows were run with ``MUTANT_JOBS=3 dv/mutants/run.sh ID ...``. The verdicts of the new rows are given below, with the wall-clock time of each row. Every moved row is killed except M94, which survives as listed.

.. list-table::
   :header-rows: 1
   :widths: 24 22 18 36

   * - Rows
     - Test
     - Time per row
     - Verdict
   * - M112 to M115 (lane)
     - ``lane-test``
     - 12 to 31 s
     - Killed
   * - M116 to M119 (address generator)
     - ``ilv-test``
     - 11 to 17 s
     - Killed
   * - M120 to M123 (encoder)
     - ``enc-test``
     - 11 to 14 s
     - Killed
   * - M124, M125, M140, M141 (HARQ header stage)
     - ``harq-test``
     - 11 to 17 s
     - Killed, M141 after a new phase
   * - M126 to M129 (descriptor checker)
     - ``sched-test``
     - 15 to 22 s
     - Killed, M128 and M129 after a new case
   * - M130 to M133 (engine)
     - ``engine-test``
     - 12 to 81 s
     - Killed
   * - M134, M135 (channel loader)
     - ``loader-test``
     - 6 and 8 s
     - Killed
   * - M136 to M139 (bank network)
     - ``ilv-test``
     - 12 to 21 s
     - Killed

Three rows survived their tests at first. Each got a new check in its unit's testbench, which passes on the design and kills the row (``dv/mutants/run.sh M128 M129 M141``, 13 to 16 s each).

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Row
     - Fault
     - Check that catches it
   * - M128
     - The residue check of a duo-binary set subtracts P instead of adding it, which moves the residues of S(1) and S(3) by 2. Every set of the test passed or failed the rule alike either way.
     - Case ``duo-binary rule edges`` of ``sched-test`` posts a set with residues 0, 2, 3 and 1 (P = 1, S = 0, 1, 1, 2), which passes, and one with residues 0, 0, 3 and 3 (S = 0, 3, 1, 0), which fails with ILV_COLLISION. The fault swaps both outcomes.
   * - M129
     - An S(l) equal to the limit passes the range check. The test had no S exactly at the limit.
     - The same case posts S(0) = 512 in a duo-binary set and S(0) = 1,024 in a binary set, each PSET_INVALID at K = 1,024 and accepted at K = 2,048.
   * - M141
     - The header write of a storing job also waits on the read slot one past the open reads, which holds the source of the header read four reads back. A storing job to that buffer then waits for a read that no job will issue.
     - Phase ``store to a source read four reads before`` of ``harq-test`` sends four combining jobs and then one storing job to the source of the first, with no job behind it. The assertion ``a_wait_bounded`` of the header stage fires.

To measure the whole step, the other 63 rows were then run the same way. The two runs took 390 s and 646 s on the shared 8-core machine under a load average of about 20, so the 120 rows took 1,036 s on three jobs. The cache had been filled by one run of the eight unit tests of the first run, so the first rows of the other tests built their testbench whole (M59, M60 and M88 of ``rate-rec-test`` in 158 to 165 s, M69 of ``engine-test-32`` in 228 s). Of the 120 rows, 116 are killed, M49 and M56 are waived and M62 and M94 are listed. The ``engine-test`` rows took 12 to 85 s, the longest being M05, which ends on the watchdog.

The table below counts the rows of each unit and how many of them change a control line, as the draw classifies lines.

.. list-table::
   :header-rows: 1
   :widths: 34 10 10 46

   * - Unit
     - Rows
     - Control
     - IDs
   * - Host registers
     - 4
     - 2
     - M07, M08, M12, M51
   * - Statistics
     - 5
     - 2
     - M03, M45, M46, M47, M48
   * - Scheduler
     - 9
     - 4
     - M06, M54, M55, M56, M106, M126, M127, M128, M129
   * - AXI master
     - 6
     - 6
     - M09, M11, M14, M15, M52, M107
   * - Rate recovery and stream matcher
     - 14
     - 7
     - M59, M60, M73, M74, M75, M76, M86, M87, M88, M89, M90, M91, M92, M93
   * - HARQ combiner
     - 15
     - 8
     - M31, M32, M33, M34, M61, M62, M85, M102, M103, M104, M105, M124, M125, M140, M141
   * - Channel loader
     - 11
     - 10
     - M21, M22, M23, M30, M53, M98, M99, M100, M101, M134, M135
   * - Engine controller and memories
     - 13
     - 8
     - M04, M05, M16, M18, M24, M26, M27, M69, M70, M130, M131, M132, M133
   * - Interleaver and bank network
     - 12
     - 5
     - M17, M28, M49, M50, M116, M117, M118, M119, M136, M137, M138, M139
   * - Lane
     - 6
     - 3
     - M65, M77, M112, M113, M114, M115
   * - CRC
     - 4
     - 3
     - M20, M42, M43, M44
   * - Output packer
     - 4
     - 2
     - M41, M82, M83, M84
   * - Encoder
     - 17
     - 11
     - M36, M37, M66, M67, M68, M94, M95, M96, M97, M108, M109, M110, M111, M120, M121, M122, M123
   * - All units
     - 120
     - 71
     -
