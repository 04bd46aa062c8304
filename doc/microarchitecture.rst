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

The engine holds two channel buffers, the extrinsic class memories, the a-priori reuse memory, the forward and backward state-metric stacks, the window boundary registers, the two hard-decision buffers and two CRC units. Lane j decodes natural window j in D1 and interleaved window sigma(j) in D2 (the window v with (P*v) mod M = j). The lanes run in lockstep, so every large memory is a few wide RAMs, and every RAM write is a whole row.

A half-iteration presents W + 8 radix-4 steps to each recursion of every lane. In cycle c = 0 to 7 the forward recursion takes warm-up step c-8 and the backward recursion warm-up step W+7-c, which are the G = 16 trellis steps on each side of the window (see the algorithm specification, section "Window boundaries"). From cycle 8 on, the X-shaped schedule of the reference (section "New high throughput architecture") follows unchanged: in its cycle c = 0 to W-1 every lane advances its forward recursion by radix-4 step c and its backward recursion by step W-1-c. The warm-up reuses the lane's own add-compare-select units, as it is just the first eight steps of each recursion. A half-iteration takes at most W + 24 cycles (W + 23 as built: W + 8 steps, two idle cycles in the middle and 13 cycles of pipeline).

The engine is organized as follows.

- Two idle cycles separate the storing half from the emitting half of the X schedule. With LANE_MET_LAT = 2, the first emit step needs a metric that the lane shows only then, so the last two stack rows are held in flops and forwarded. Warm-up steps are neither stored nor emitted, so the metric stacks and the reuse memory keep W/2 rows.
- The channel buffer of a block is two RAMs, one for rows 0 to W/2-1 and one for rows W/2 to W-1. A warm-up cycle c reads row W-8+c for the forward recursion and row 7-c for the backward one, so each RAM is read once per cycle, as in the X schedule.
- A warm-up step needs the values of the neighbouring window, which sit in another lane of the same row. The engine reads each channel row one stage ahead of the lanes and registers it after a rotation across the M lanes: in a forward warm-up cycle lane j takes lane (j - r) mod M, in a backward warm-up cycle lane (j + r) mod M, with r = 1 in D1 and r = P mod M in D2, and the rotation is 0 in every other cycle. D1 uses the s and p1 fields and D2 the p2 field of the rotated row. No lane has a second read port.
- The a-priori values of a warm-up step come through the class memories and the read network with the rotation of the address generator, like those of any other step.
- The window boundaries are captured in the emitting half, LANE_MET_LAT cycles after X step W-8 is presented, when the lane shows the input metrics of forward step W-8 (alpha at local offset N-G) and of backward step 7 (beta at local offset G). The forward vectors are then rotated up by r lanes and the backward vectors down by r lanes, one lane per cycle, into the register set of D1 or D2. The rotation ends long before the next half-iteration of the same kind starts. The first iteration of a block starts every lane from zeros.
- Each block keeps one hard-decision buffer for all its iterations, and the two buffers alternate between blocks. Stability is found by comparing each bit with the value it overwrites. A block waits before ``eng_start`` only while both buffers hold results that the packer has not read, so the decode bound holds from ``eng_start``.
- One CRC unit checks the decoding block for early termination and is set up at ``eng_start``. A second one in the output stage computes the final status of each result.
- Each channel buffer has its own address generator, set up when the first row of its block arrives, so the setup overlaps the load.
- ``res.status`` is 0 when ``decoded`` is set, and the final status travels on the last hard-decision beat.

SISO lane
~~~~~~~~~

``alf_siso_lane`` has no memory. The engine presents, in one cycle, the inputs of one forward and one backward radix-4 step:

- ``fwd_valid`` with ``fwd_lu``, ``fwd_lp`` and ``fwd_ls`` for the two trellis steps of one radix-4 step (index 0 the earlier one). ``fwd_ls`` is ys in D1 and 0 in D2. ``fwd_first`` marks the first step of the recursion (the first warm-up step), which starts from ``fwd_init`` instead of the lane's own metric.
- ``bwd_valid`` with the inputs of the two trellis steps of one backward radix-4 step, and ``bwd_first`` with ``bwd_init`` on the first.
- ``fwd_emit`` and ``bwd_emit`` in the emitting half of the X schedule, with ``fwd_peer`` = the backward metric that ``bwd_metric`` showed for the same radix-4 step, and ``bwd_peer`` = the forward metric that ``fwd_metric`` showed for it.

The lane promises:

- ``fwd_metric`` shows, LANE_MET_LAT = 2 cycles after a forward step is presented, that step's input metric (alpha at its first trellis step). One cycle after the last step's input metric it shows the metric after the last step, and holds it until the next step. ``bwd_metric`` does the same for the backward recursion (beta after its second trellis step, then beta at 0 after the last step).
- ``fwd_out_valid`` rises LANE_EXT_LAT = 10 cycles after an emit step is presented, with ``fwd_ext`` and ``fwd_hd`` for its two trellis steps. ``fwd_ext`` is sat(e + ls), with e and sat as in the algorithm specification, and ``fwd_hd`` is 1 where L < 0. The backward side is the same.
- Steps of consecutive half-iterations may be presented back to back, but then the final metric of the first is not shown. The emitting half must start at least one idle cycle after the storing half, so that the peer metric of its first step is available.
- ``ext_scale`` must stay stable while emit steps are in flight.

The metrics are 12-bit modulo values. The engine only stores them and hands them back.

Interleaver address generator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``alf_ilv_agen`` is set up once per block: ``setup_start`` with K, P and S stable until ``setup_done``, which rises within 64 cycles and stays high until the next setup. It then gives M (``windows``), N (``win_len``) and P mod M (``p_mod_m``). Its only arithmetic on signals is addition, subtraction, comparison and shifts, and a sequential divider during setup.

A half-iteration starts with ``hi_start`` together with the first ``adv``, and ``hi_d2`` is stable through it. It has W + 8 ``adv`` cycles. For ``adv`` cycle c (c = 0 to W+7), AGEN_LAT = 1 cycle later ``addr_valid`` is high with four addresses: port 0 for local offset 2c-16, port 1 for 2c-15, port 2 for 2t and port 3 for 2t+1, t = W+7-c. The offsets therefore run over -G to N+G-1, and the first eight cycles are the warm-up.

For an offset x, D1 gives class x mod 4, row (x mod N) div 4 and rotation M-1 for x < 0, 0 for 0 <= x < N and 1 for x >= N. That is the neighbouring window, one lane down or up. D2 gives, with v = pi(x mod K), rotation v div N, class (v mod N) mod 4 and row (v mod N) div 4, so the window of a warm-up position is carried in the rotation like any other. ``collision`` is high with an address set of D2 in which two ports share a class.

The trackers step by two offsets per ``adv``. In D2 the forward ones start at pi(K-16) and pi(K-15), and the backward ones at pi(N+14) and pi(N+15). The setup forms these from pi(0), pi(1), pi(-2) and pi(-1) with 16*P mod K, and moves the backward ones by P mod M windows (N*P is (P mod M)*N modulo K). Because G is a multiple of 4, the trackers step through the same phases of the pattern S as without the warm-up.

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
