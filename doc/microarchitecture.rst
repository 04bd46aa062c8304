Microarchitecture
=================

This document describes how the units of Allegheny-FEC divide the work and what each one promises at its internal boundaries. The external behaviour is fixed in the interface specification, and the arithmetic in the algorithm specification. Types and constants named here are those of ``alf_pkg``.

Block diagram
-------------

::

    AXI4-Lite --> alf_host_regs <--> alf_stats
                      |  ring, set and timing registers
                      v
    memory <--> alf_axi_master <--> alf_sched --job--> alf_rate_rec <-- LLR stream
                      ^                 ^   ^              |  requests --> LLR request port
                      |                 |   +--reports-----+
                      |                 |                  v  position groups
                      |                 |            alf_chan_loader
                      |                 |                  |  rows
                      |                 |                  v
                      +--- alf_out_packer x E <---- alf_engine x E
                                        reports

Conventions
-----------

Every internal transfer uses a valid and ready pair. A sender holds its data stable while valid is high and ready is low, and never withdraws valid. All state is reset by the synchronized active-low reset, and no unit raises a ready or a valid output during reset. The configuration struct ``alf_cfg_t`` gives the number of engines E, the number of lanes L per engine and the largest K. The shipped build is E = 4, L = 32, and the tests also use E = 1, L = 4.

Job flow
--------

1. ``alf_sched`` fetches descriptors, checks them against a one-cycle snapshot of the named parameter set, and builds an ``alf_job_t`` for each good decode descriptor. It fills every field except the clip and non-zero counts, including the target engine.
2. ``alf_rate_rec`` takes the job, issues the LLR request, matches packets, and sends position groups to the loader. On an input failure it sends a report to the scheduler.
3. ``alf_chan_loader`` builds the block in a staging buffer and copies it row by row into the target engine.
4. ``alf_engine`` decodes and hands the result and hard decisions to its ``alf_out_packer``.
5. The packer writes the output buffer and sends the final report to the scheduler.
6. The scheduler writes completion records in ring order per queue.

Scheduler to rate recovery
--------------------------

``job`` carries one decode job per transfer, in dispatch order. The rate recovery may hold ``job_ready`` low while its request table is full.

Reports
-------

A report (``alf_report_t``) names the job by queue and reorder index and gives its final status. Reporter 0 is rate recovery, reporter 1+e is the packer of engine e. Rate recovery reports only input failures (INPUT_LABEL, INPUT_SHORT, INPUT_LONG, INPUT_TIMEOUT), with ``engine_valid`` set so that the scheduler releases the job's engine assignment. Packers report every job that reached an engine, with ``engine_valid`` clear. Iterations and counts are meaningful only with status OK, CRC_FAIL or NO_CRC. Every dispatched decode job gets exactly one report.

Rate recovery to the loader
---------------------------

An ``alf_grp_t`` item is either a data group or an end mark, and ``job`` is valid on both. Data group g of a job holds positions 64g to 64g+63 in natural order. Position i is in ``pos[i mod 64]`` as {p2, p1, s}, with s in bits 5:0, p1 in bits 11:6 and p2 in bits 17:12. Every job that owns a packet sends 0 to K/64 data groups and then exactly one end mark. A good job sends exactly K/64 groups and an end mark with ``fail`` clear, whose ``job`` carries the clip and non-zero counts. A job that fails after its packet started sends an end mark with ``fail`` set, and the loader discards what it has. A job that fails before its packet starts sends nothing to the loader.

Loader to engine
----------------

The loader copies one finished block into its target engine as W = K/(2M) rows, row t holding radix-4 step t of every window. ``ld_sop`` marks row 0 and ``ld_eop`` row W-1, ``ld_job`` is valid on every row, and rows of two blocks never interleave on the shared bus. ``ld_valid`` is raised only for the target engine. The engine may hold ``ld_ready`` low at any row.

Lane j of ``ld_data`` (bits j*36 upward) holds two position records, the even position 2t in bits 17:0 and the odd position 2t+1 in bits 35:18, each as {p2, p1, s}. The s and p1 values are those of natural window j. The p2 values are those of interleaved window v = sigma(j), the window with (P*v) mod M = j, at interleaved offsets 2t and 2t+1. Lanes j >= M carry zeros.

Engine to packer
----------------

For every block the engine first offers ``res``. With ``decoded`` set, K/64 hard-decision beats follow on ``hd``, bit b of beat n being hd(64n + b), and the last beat carries the final status (OK, CRC_FAIL or NO_CRC). With ``decoded`` clear, ``status`` is the failure (ILV_COLLISION) and no beats follow. ``res.job`` is the loaded job, and ``res.iterations`` the iterations used.

Engine status to the scheduler
------------------------------

``eng_start`` pulses when the engine starts decoding a loaded block. ``eng_done`` pulses when that block has stopped decoding and its channel buffer is free. ``eng_remaining`` is loaded with the block's decode bound T(K, I) at the start and counts down to 0, and it is 0 while the engine is idle. The engine raises ``eng_done`` no later than T(K, I) cycles after ``eng_start``.

The scheduler keeps, per engine, the count of assigned jobs (dispatched and not yet released by ``eng_done`` or an input-failure report) and a first-in first-out list of the bounds of jobs not yet started. Jobs of one engine start or fail in dispatch order, so ``eng_start`` and an input-failure report for that engine both remove the head of its list.

Memory clients
--------------

A client request (``alf_mem_req_t``) gives a 64-byte aligned address and 1 to 256 beats. For a read, the master returns the beats in order, with ``last`` on the final beat of the request and ``err`` on every beat whose AXI response was an error. For a write, the client presents the data beats of its requests in request order, with ``last`` on the final beat of each request, and receives one response per request, in order, with ``err`` set if any burst of it returned an error. The master splits requests into bursts of at most 16 beats that never cross a 4 KB boundary. Read and write data are not accepted ahead of their request.

======  =========  ====================================
Client  AXI ID     Use
======  =========  ====================================
rd 0    0          descriptor reads
rd 1    8          HARQ reads (idle)
wr 0    1          completion records
wr 1+e  2+e        output of engine e
wr E+1  9          HARQ writes (idle)
======  =========  ====================================

Decoder engine
--------------

The engine holds two channel buffers, the extrinsic class memories, the a-priori reuse memory, the forward and backward state-metric stacks, the window boundary registers, the two hard-decision buffers and two CRC units. It runs the X-shaped schedule of the reference (section "New high throughput architecture"): in cycle c of a half-iteration (c = 0 to W-1) every lane advances its forward recursion by radix-4 step c and its backward recursion by step W-1-c. A half-iteration takes at most W + 16 cycles (W + 15 as built). The lanes run in lockstep, so every large memory is a few wide RAMs, and every RAM write is a whole row.

The engine is organized as follows.

- Two idle cycles separate the storing half from the emitting half of a half-iteration. With LANE_MET_LAT = 2, the first emit step needs a metric that the lane shows only then, so the last two stack rows are held in flops and forwarded.
- Each block keeps one hard-decision buffer for all its iterations, and the two buffers alternate between blocks. Stability is found by comparing each bit with the value it overwrites. A block waits before ``eng_start`` only while both buffers hold results that the packer has not read, so the decode bound holds from ``eng_start``.
- One CRC unit checks the decoding block for early termination and is set up at ``eng_start``. A second one in the output stage computes the final status of each result.
- Each channel buffer has its own address generator, set up when the first row of its block arrives, so the setup overlaps the load.
- ``res.status`` is 0 when ``decoded`` is set, and the final status travels on the last hard-decision beat.

SISO lane
~~~~~~~~~

``alf_siso_lane`` has no memory. The engine presents, in one cycle, the inputs of one forward and one backward radix-4 step:

- ``fwd_valid`` with ``fwd_lu``, ``fwd_lp`` and ``fwd_ls`` for trellis steps 2c (index 0) and 2c+1 (index 1). ``fwd_ls`` is ys in D1 and 0 in D2. ``fwd_first`` marks c = 0, where the step starts from ``fwd_init`` instead of the lane's own metric.
- ``bwd_valid`` with the inputs of steps 2t and 2t+1, t = W-1-c, and ``bwd_first`` with ``bwd_init`` at c = 0.
- ``fwd_emit`` and ``bwd_emit`` in the second half (c >= W/2), with ``fwd_peer`` = the backward metric that ``bwd_metric`` showed for step c, and ``bwd_peer`` = the forward metric that ``fwd_metric`` showed for step t.

The lane promises:

- ``fwd_metric`` shows, LANE_MET_LAT = 2 cycles after a forward step is presented, that step's input metric (alpha at trellis step 2c). One cycle after the last step's input metric it shows the metric after the last step, and holds it until the next step. ``bwd_metric`` does the same for the backward recursion (beta at 2t+2, then beta at 0 after the last step).
- ``fwd_out_valid`` rises LANE_EXT_LAT = 10 cycles after an emit step is presented, with ``fwd_ext`` and ``fwd_hd`` for trellis steps 2c and 2c+1. ``fwd_ext`` is sat(e + ls), with e and sat as in the algorithm specification, and ``fwd_hd`` is 1 where L < 0. The backward side is the same for steps 2t and 2t+1.
- Steps of consecutive half-iterations may be presented back to back, but then the final metric of the first is not shown. The emitting half must start at least one idle cycle after the storing half, so that the peer metric of its first step is available.
- ``ext_scale`` must stay stable while emit steps are in flight.

The metrics are 12-bit modulo values. The engine only stores them and hands them back.

Interleaver address generator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``alf_ilv_agen`` is set up once per block: ``setup_start`` with K, P and S stable until ``setup_done``, which rises within 64 cycles and stays high until the next setup. It then gives M (``windows``), N (``win_len``) and P mod M (``p_mod_m``). Its only arithmetic on signals is addition, subtraction, comparison and shifts, and a sequential divider during setup.

A half-iteration starts with ``hi_start`` together with the first ``adv``, and ``hi_d2`` is stable through it. For each ``adv`` (cycle c), AGEN_LAT = 1 cycle later ``addr_valid`` is high with four addresses: port 0 for offset 2c, port 1 for 2c+1, port 2 for 2t and port 3 for 2t+1, t = W-1-c. For an offset x, D1 gives class x mod 4, row x div 4 and rotation 0. D2 gives, with v = pi(x), rotation v div N, class (v mod N) mod 4 and row (v mod N) div 4. ``collision`` is high with an address set of D2 in which two ports share a class.

Bank network
~~~~~~~~~~~~

``alf_bank_net`` moves one row between the four class memories and the four ports with a rotation modulo M, with BANK_NET_LAT = 1 cycle of latency.

- Read (``WRITE`` = 0): ``in_data[c]`` is the row read from class memory c. ``out_data[p][j] = in_data[sel_cls[p]][(j + sel_rot[p]) mod M]`` for j < M, and 0 for j >= M.
- Write (``WRITE`` = 1): ``in_data[p][j]`` is lane j's value for port p. For the port p with ``sel_cls[p]`` = c, ``out_data[c][(j + sel_rot[p]) mod M] = in_data[p][j]`` and ``out_we[c]`` is set. If two ports select one class, the lower port number wins.

Parallel CRC
~~~~~~~~~~~~

``alf_crc_par`` takes the polynomial and length with ``cfg_load`` and raises ``cfg_ready`` within 80 cycles. ``start`` presets the register, at least one cycle before the first data beat. Each ``data_valid`` beat carries 64 message bits, bit 0 first. ``result_valid`` pulses at most 4 cycles after the beat with ``data_last``, and ``result_pass`` is high when the register is zero (always, for length 0).

Scheduler
---------

``alf_sched`` keeps, per queue, a prefetch buffer of four descriptors, the checked jobs waiting for dispatch, a 16-entry reorder buffer indexed by dispatch sequence, and the completion ring state. The checker takes one descriptor at a time, so the sequential GCD (at most 30 cycles) is shared by all queues. Completion records are written one at a time in ring order per queue. CQ_PROD advances and the completion event is raised only when the record's write response has returned.

Rate recovery and loader
------------------------

``alf_rate_rec`` takes one 64-LLR beat per cycle. Its outstanding-request table holds up to 16 requests. The loader has two staging buffers of one block each, so one can be copied into an engine while the next fills. A staging buffer holds radix-4 step t of window w in bank (w + t) mod L, so one step of every window is read in one cycle.

Output packer
-------------

Each engine has its own packer. It packs eight hard-decision beats into each 512-bit data beat, writes the data from OUT_ADDR + 64, then the header at OUT_ADDR, and reports to the scheduler when every write response has returned.

Encoder
-------

``alf_encoder`` sits beside the decode path. It takes encode jobs from the scheduler's encode port, reads each block from the bit stream into one of three input buffers, and runs two passes over it at 32 trellis steps per cycle per constituent. A block moves through three stages, each on its own buffer, so up to three blocks are in the encoder at once:

========  =========================================  =========================
Stage     Work                                       Cycles at K = 8,192
========  =========================================  =========================
Load      bit stream into the buffer, pass 1 of      128 (one beat per cycle)
          the first constituent on the fly
Pass 1    pass 1 of the second constituent           256 + 4
Pass 2    both constituents from their circulation   256 + 1 + 8
          states, puncturing and packing
========  =========================================  =========================

Pass 1 of one block overlaps pass 2 of the previous one, and the next block loads meanwhile, so in steady state a block leaves every K/32 + 1 cycles. The encoder unit test measures 257 cycles per K = 8,192 block back to back at R = 1/3 and at R = 8/9, which is 17.0 Gb/s at 533 MHz against the budget of 364 cycles (12 Gb/s), with a full-rate bit source and no coded-stream backpressure (``make -f dv/unit/enc/enc.mk enc-test``).

Job intake and ordering
~~~~~~~~~~~~~~~~~~~~~~~

``job_ready`` is high when one of the three buffers is free and the eight-entry completion table has room. Every job taken gets the next entry of the completion table, which reports strictly in intake order. A job whose permutation is not contention-free is marked ILV_COLLISION in its entry at once and gets no buffer and no request. Every other job takes the lowest free buffer, and its job fields are kept with the buffer. An input failure marks the entry with its status and frees the buffer. A good job's entry is marked OK when its beat with ``m_tlast`` is accepted. The head entry is reported when it is marked. The encoder is reporter E + 2, and its reports have ``engine_valid`` clear.

Bit stream
~~~~~~~~~~

``alf_enc_match`` is a sibling of the rate-recovery matcher ``alf_rr_match`` with the same rules, table layout and timer, specialized to 64-bit beats without TKEEP and to a length of K/64 beats. Reuse of ``alf_rr_match`` by parameter was not taken because its length plan, TKEEP count and 512-bit holding register are built in. Its table has one entry per buffer and holds the buffer number and completion entry of each request. The request channel issues the entries in intake order. A beat that starts a packet is compared with the oldest outstanding entry and with every later one. A match with a later entry fails every older one with INPUT_LABEL in one cycle, and the beat is held for one cycle and classified again against the new head, as is a beat whose TUSER changes inside a packet. Packets that match nothing are drained and raise ``drop_event`` once. The timer counts the cycles with ``s_tready`` high since the last beat of the oldest request, is cleared when that request retires, and lowers ``s_tready`` one cycle ahead of firing. The stream is never held back by the encoder itself, because a request exists only for a job that already owns a buffer.

Input buffers
~~~~~~~~~~~~~

Each buffer holds K_MAX bits in two copies, which are written together by every beat (design-review finding DR-7):

- the natural copy, one 64-bit word per beat, read 32 bits at a time by pass 2 for the systematic bits and the first constituent;
- the interleaved copy, 32 banks of K_MAX/64 words of two bits. Bit i is in bank i mod 32, word i div 64, bit (i div 32) mod 2. One beat writes one word of every bank.

The interleaved addresses of steps 32c to 32c+31 are pi(32c + t) = (pi(t) + 32*B(c)) mod K with B(c) = (c*P) mod (K/32), because 32c + t and t have the same residue mod 4. Their bank is pi(t) mod 32, which differs for every t of a contention-free permutation, so each bank serves exactly one step per cycle. Bank b reads its bit at bank row (h(b) + B(c)) mod (K/32), where h(b) = pi(t) div 32 for the step t that maps to bank b. A setup unit computes pi(t) for t = 0..31 once per job, one t per cycle with the running sum P*t mod K, and fills the per-buffer tables h(b) and bank(t), together with P mod (K/32). Everything after setup uses additions and compares only: B(c) grows by P mod (K/32) per chunk with one conditional subtraction, and every bank adds B(c) to its h(b) with one more. A 32-to-32 crossbar with static selects then puts the bank outputs into step order.

Constituent encoders
~~~~~~~~~~~~~~~~~~~~

The constituent code is linear, so 32 steps are computed in look-ahead form. With A the zero-input state transition, the state after a chunk is S' = A^32 S xor F u, and the parity of step t is p(t) = H(t) S xor G(t) u, where F, G(t) and H(t) are constant bit matrices built at elaboration from the algorithm specification's trellis. G(t) u is a balanced XOR tree of at most 32 inputs and is registered a cycle before the state recursion, so the loop through the state register is one matrix of three bits plus one XOR. Pass 1 of the first constituent uses the same form with 64 steps per beat while the block loads. Pass 1 of the second constituent reads 32 interleaved bits per cycle. Both start from state 0 and leave the final states Z1 and Z2 with the buffer.

The circulation state C = (I xor A^K)^-1 Z depends only on K mod 7 and Z, because A^7 = I. It comes from a 6-by-8 constant table built at elaboration by searching the eight states for the one that solves the equation. K mod 7 is the sum of the octal digits of K, reduced twice. Pass 2 starts both constituents from their circulation states.

Puncturing and packing
~~~~~~~~~~~~~~~~~~~~~~

Pass 2 produces 32 positions per cycle, 96 mother bits in transmission order. The keep masks of the chunk come from the job's masks repeated to 48 phases and read from the chunk's phase, which grows by 32 mod T per chunk. A prefix count of the kept bits gives each bit's place, and a compaction network of seven shift stages (1 to 64) packs the kept bits to the bottom. A 256-bit accumulator appends them and emits a 128-bit beat whenever it holds 128 bits. After the last chunk of a block, one flush cycle emits the remaining bits with their count and ``m_tlast``, or marks the last full beat when nothing remains.

The coded stream sits behind a FIFO. Pass 2 issues a chunk only when the FIFO has room for every chunk still in its pipeline, because no chunk emits more than one beat. Backpressure therefore stops pass 2 at its issue stage, and nothing behind the issue stage stalls.

Reset
~~~~~

The encoder abandons every job on reset. ``job_ready``, ``req_valid``, ``s_tready``, ``m_tvalid`` and ``rep_valid`` are low during reset and in the first cycle after it.
