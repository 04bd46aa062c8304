Microarchitecture
=================

This document describes how the units of Allegheny-FEC divide the work and what each one promises at its internal boundaries. The external behaviour is fixed in the interface specification, and the arithmetic in the algorithm specification. Types and constants named here are those of ``alf_pkg``.

Block diagram
-------------

::

    AXI4-Lite --> alf_host_regs <--> alf_stats
                      |  ring, set and timing registers
                      v
    memory <--> alf_axi_master <--> alf_sched --job--> alf_harq --job--> alf_rate_rec <-- LLR stream
                   ^      ^             ^   ^              ^  ^               |  requests --> LLR request port
                   |      +-------------|---|--------------+  +---groups------+
                   |                    |   +--reports (rate recovery, alf_harq)
                   |                    |                  v  position groups
                   |                    |            alf_chan_loader
                      |                 |                  |  rows
                      |                 |                  v
                      +--- alf_out_packer x E <---- alf_engine x E
                                        reports

Conventions
-----------

Every internal transfer uses a valid and ready pair. A sender holds its data stable while valid is high and ready is low, and never withdraws valid. The top's synchronizer releases the active-low reset, and the top passes it to every unit that it instantiates through a release stage for that unit (``alf_reset_stage``, a flip-flop that clears at once and sets on the next clock edge, named after its unit, for example ``u_sched_reset``). A reset tree of the whole top that starts at one flip-flop cannot be timed against the input budget of one unit. With a stage per unit, the top's part of the reset is a net of about 15 loads, and each unit's reset tree starts at one flip-flop beside the unit and is timed in the unit's own runs from its ``rst_n`` input delay. All state is reset by that unit reset, every unit leaves reset on the same edge, and no unit raises a ready or a valid output during reset. The configuration struct ``alf_cfg_t`` gives the number of engines E, the number of lanes L per engine and the largest K. The shipped build is E = 4, L = 32, and the tests also use E = 1, L = 4.

Job flow
--------

1. ``alf_sched`` fetches descriptors, checks them against a one-cycle snapshot of the named parameter set, and builds an ``alf_job_t`` for each good descriptor. It fills every field except the clip and non-zero counts and the HARQ count, including ``pset`` and, for a decode job, the target engine. Decode jobs leave on ``job``, encode jobs on ``enc_job``.
2. ``alf_harq`` checks the source header of a combining job and writes the invalid destination header of a storing job, and passes the job on in dispatch order.
3. ``alf_rate_rec`` takes the job, issues the LLR request, matches packets, and sends position groups back through ``alf_harq``, which combines them with the source data and writes the sums, to the loader. Input failures are reported as described under Rate recovery to the loader.
4. ``alf_chan_loader`` builds the block in a staging buffer and copies it row by row into the target engine.
5. ``alf_engine`` decodes and hands the result and hard decisions to its ``alf_out_packer``.
6. The packer writes the output buffer, commits the HARQ destination header of a storing job, and sends the final report to the scheduler.
7. The scheduler writes completion records in ring order per queue.

Scheduler to rate recovery
--------------------------

``job`` carries one decode job per transfer, in dispatch order, to ``alf_harq``, which hands it on to rate recovery in the same order. A job without HARQ flags passes through one register stage. The rate recovery may hold ``job_ready`` low while its request table is full. The job that reaches rate recovery carries the destination COUNT in ``harq_count``.

Reports
-------

A report (``alf_report_t``) names the job by queue and reorder index and gives its final status. The scheduler has NUM_REP = E + 3 report ports:

=============  ===================  ============================================================  ================
Port           Reporter             Statuses                                                      ``engine_valid``
=============  ===================  ============================================================  ================
``rep[0]``     rate recovery        input failures of jobs without HARQ flags                     set
``rep[1+e]``   packer of engine e   every job that reached the engine                             clear
``rep[E+1]``   ``alf_harq``         HARQ_MISMATCH, BUS_ERROR, input failures of HARQ jobs         set
``rep[E+2]``   encoder              every encode job (OK, an INPUT status or ILV_COLLISION)       clear
=============  ===================  ============================================================  ================

A report with ``engine_valid`` set releases the named job's engine assignment. Iterations and counts are meaningful only with status OK, CRC_FAIL or NO_CRC, and the scheduler writes them as 0 for an encode job whatever the report carries. Every dispatched job gets exactly one report. The reports are taken round robin, one per cycle, together with the scheduler's own check failures.

Rate recovery to the loader
---------------------------

An ``alf_grp_t`` item is either a data group or an end mark, and ``job`` is valid on both. Data group g of a job holds positions 64g to 64g+63 in natural order. Position i is in ``pos[i mod 64]`` as {p2, p1, s}, with s in bits 5:0, p1 in bits 11:6 and p2 in bits 17:12. Rate recovery sends, for every job it takes, 0 to K/64 data groups and then exactly one end mark, in the order it took the jobs. A good job sends exactly K/64 groups and an end mark with ``fail`` clear, whose ``job`` carries the clip and non-zero counts. A job that fails sends an end mark with ``fail`` set and its input status in ``status``. When the job fails before its packet starts (INPUT_LABEL, or INPUT_TIMEOUT before any beat), that end mark follows no data group. Rate recovery reports the input failure of a job without HARQ flags itself, at once. For a job with HARQ_COMBINE or HARQ_STORE it sends no report, and ``alf_harq`` reports the status of the failed end mark once the job's buffer traffic has finished (see End marks and reports).

The groups pass through ``alf_harq`` on their way to the loader, with the same format. ``alf_harq`` replaces the values of a combining job by clip6 of the sums, leaves the counts alone, and may turn a good end mark into a failed one (a source read error). The loader discards what it holds of a failed job. It accepts an end mark with ``fail`` set at any time, also while both staging buffers hold finished blocks, and needs no buffer for it.

Loader to engine
----------------

The loader copies one finished block into its target engine as W = K/(2M) rows, row t holding radix-4 step t of every window. ``ld_sop`` marks row 0 and ``ld_eop`` row W-1, ``ld_job`` is valid on every row, and rows of two blocks never interleave on the shared bus. ``ld_valid`` is raised only for the target engine. The engine may hold ``ld_ready`` low at any row.

Lane j of ``ld_data`` (bits j*36 upward) holds two position records, the even position 2t in bits 17:0 and the odd position 2t+1 in bits 35:18, each as {p2, p1, s}. The s and p1 values are those of natural window j. The p2 values are those of interleaved window v = sigma(j), the window with (P*v) mod M = j, at interleaved offsets 2t and 2t+1. Lanes j >= M carry zeros.

Engine to packer
----------------

For every block the engine first offers ``res``. With ``decoded`` set, K/64 hard-decision beats follow on ``hd``, bit b of beat n being hd(64n + b), and the last beat carries the final status (OK, CRC_FAIL or NO_CRC). With ``decoded`` clear, ``status`` is the failure (ILV_COLLISION) and no beats follow. ``res.job`` is the loaded job, and ``res.iterations`` the iterations used.

HARQ outcomes to the packers
----------------------------

``alf_harq`` has one store outcome port per engine (``store_valid``, ``store_ready`` and ``store_err``), which goes to the packer of that engine. It sends exactly one outcome for every storing job whose end mark it passes to the loader with ``fail`` clear, on the port of the job's engine, once every sum write of the job has its response. ``store_err`` is set if any of those responses was an error. Outcomes leave in the order of the end marks, which on one engine is the order of its results. An outcome can be offered before its end mark reaches the loader. A job whose end mark has ``fail`` set never reaches an engine and gets no outcome.

The packer takes the outcome of a storing job in the same cycle as its result, so it holds ``res_ready`` low for a storing job until the outcome is there. The outcome normally arrives during the decode, because a sum write answers within a few hundred cycles and a block decodes for more than a thousand.

Engine status to the scheduler
------------------------------

``eng_start`` pulses when the engine starts decoding a loaded block. ``eng_done`` pulses when that block has stopped decoding and its channel buffer is free. ``eng_remaining`` is loaded with the block's decode bound T(K, I) at the start and counts down to 0, and it is 0 while the engine is idle. The engine raises ``eng_done`` no later than T(K, I) cycles after ``eng_start``.

The scheduler keeps two assignment entries per engine, oldest first. An entry names its job (queue and reorder index), holds the job's decode bound and a started flag, and lives from dispatch until the job is released. The events act on them as follows:

- Dispatch appends an entry that is not started.
- ``eng_start`` marks the oldest entry that is not started.
- ``eng_done`` removes the started entry.
- A report with ``engine_valid`` set removes exactly the entry that names the reported job.

Jobs of one engine start in dispatch order, but they do not fail in that order: a header mismatch in ``alf_harq`` can be reported while an older job of the same engine still waits for its input. So a failure removes its own entry and never the oldest. A failed job never starts. If its report arrives only after the next job of the engine has started, ``eng_start`` has marked the failed entry, and the removal then passes the started flag to the remaining entry. An engine is eligible for a job when it has no entry, or one entry and a remaining time (``eng_remaining`` plus the bounds of its entries not started) of at most LEAD_TIME. The bound of a job is computed by the checker from the job's own W, which counts couples in a duo-binary block, with a shift-and-add loop while the GCD runs. An assertion compares it with ``decode_bound`` of ``alf_pkg`` called with the job's CODE.

Memory clients
--------------

A client request (``alf_mem_req_t``) gives a 64-byte aligned address and 1 to 256 beats. For a read, the master returns the beats in order, with ``last`` on the final beat of the request and ``err`` on every beat whose AXI response was an error. For a write, the client presents the data beats of its requests in request order, with ``last`` on the final beat of each request, and receives one response per request, in order, with ``err`` set if any burst of it returned an error. The master splits requests into bursts of at most 16 beats that never cross a 4 KB boundary. Read and write data are not accepted ahead of their request. Each read client has its own 16 bursts in flight, so descriptor prefetch never holds back HARQ reads. The write clients share one limit on write bursts in flight (see the interface specification, section "AXI4 master"). Its order queue and every client's burst tracker are as deep as that limit, and each client can hold as many requests awaiting their responses, so one client can take every burst while the others are idle. A K = 8,192 block with HARQ storing issues about 45 write bursts, so the deeper limit keeps the writes flowing when responses come 200 cycles late.

The registers of the W slice have no reset, so WDATA, WSTRB and WLAST are gated with WVALID at the port and are zero while it is low (``a_w_idle_zero``).

======  =========  ====================================
Client  AXI ID     Use
======  =========  ====================================
rd 0    0          descriptor reads
rd 1    8          HARQ header and source reads
wr 0    1          completion records
wr 1+e  2+e        output of engine e
wr E+1  9          HARQ header and sum writes
======  =========  ====================================

Decoder engine
--------------

The engine holds two channel buffers, the extrinsic class memories, the a-priori reuse memory, the forward and backward state-metric stacks, the window boundary registers, the two hard-decision buffers and two CRC units. Lane j decodes natural window j in D1 and interleaved window sigma(j) in D2 (the window v with (P*v) mod M = j). The lanes run in lockstep, so every large memory is a few wide RAMs, and every RAM write is a whole row.

M, W and the code of a block are taken from its job context (``windows``, ``win_steps`` and ``code``) at ``eng_start`` and held with the extrinsic scale until the block stops. Every lane gets ``code_duo`` from the block's code. In duo-binary mode one radix-4 step is one couple, so the schedule, the warm-up, the stacks, the boundary registers, the channel buffers and the decision store work as in binary mode. Binary and duo-binary blocks can follow each other on one engine with nothing carried over, because the first iteration of every block starts from zero boundaries and masked extrinsics and is never taken as stable.

A half-iteration presents W + 8 radix-4 steps to each recursion of every lane. In cycle c = 0 to 7 the forward recursion takes warm-up step c-8 and the backward recursion warm-up step W+7-c, which are the G = 16 trellis steps on each side of the window (see the algorithm specification, section "Window boundaries"). From cycle 8 on, the X-shaped schedule of the reference (section "New high throughput architecture") follows unchanged: in its cycle c = 0 to W-1 every lane advances its forward recursion by radix-4 step c and its backward recursion by step W-1-c. The warm-up reuses the lane's own add-compare-select units, as it is just the first eight steps of each recursion. A half-iteration takes at most W + 24 cycles in both modes, and exactly that as built: W + 8 steps, two idle cycles in the middle and 14 cycles of pipeline.

The engine is organized as follows.

- Two idle cycles separate the storing half from the emitting half of the X schedule. With LANE_MET_LAT = 2, the first emit step needs a metric that the lane shows only then, so the last two stack rows are held in flops and forwarded. Warm-up steps are neither stored nor emitted, so the metric stacks and the reuse memory keep W/2 rows.
- The channel buffer of a block is two RAMs, one for rows 0 to W/2-1 and one for rows W/2 to W-1. A warm-up cycle c reads row W-8+c for the forward recursion and row 7-c for the backward one, so each RAM is read once per cycle, as in the X schedule.
- A warm-up step needs the values of the neighbouring window, which sit in another lane of the same row. The engine reads each channel row one stage ahead of the lanes and registers it after a rotation across the M lanes: in a forward warm-up cycle lane j takes lane (j - r) mod M, in a backward warm-up cycle lane (j + r) mod M, with r = 1 in D1 and r = P mod M in D2, and the rotation is 0 in every other cycle. D1 uses the s and p1 fields and D2 the p2 field of the rotated row. Lanes M and above take zero items in every cycle, so an idle lane's inputs never toggle with the channel values of the live windows. No lane has a second read port.
- The a-priori values of a warm-up step come through the class memories and the read network with the rotation of the address generator, like those of any other step.
- The lane inputs are formed behind the reuse memory, just ahead of the lane's input register, so the replay of the emitting half takes the same path as a fresh read. In binary mode a-priori value i is the low 8 bits of port i (forward) or port 2 + i (backward) plus ys, and the third value is 0. In duo-binary mode the forward couple is the 24-bit word of ports 0 and 1 and the backward couple that of ports 2 and 3, each value sign-extended. The lane's values are packed back into the port elements in the same way, with bits 11:8 zero in binary mode.
- In D2 of a duo-binary block the swap of 01 and 10 is selected by the step index of the control word. The forward couple of cycle c (warm-up or X schedule) has the parity of c and the backward couple the other parity, so exactly one of the two is swapped in every cycle. The swap is applied to the a-priori word at the lane stage, and to the lane's extrinsic values and decision bits at the write-back stage.
- The controller fails a block with ILV_COLLISION when the address generator flags a collision in any D2 step, before the first D2 write. This detector is a backstop, because the descriptor checker fails every set that breaks the mod-4 rule or the duo-binary parity rule before dispatch (see Duo-binary mode, Checks). A binary step touches all four residues of the pattern S, so the first D2 step would find every binary fault. A duo-binary step touches two couples, and a parity fault of S(1) and S(2) would show from the second step on.
- The window boundaries are captured in the emitting half, LANE_MET_LAT cycles after X step W-8 is presented, when the lane shows the input metrics of forward step W-8 (alpha at local offset N-G) and of backward step 7 (beta at local offset G). The captured vectors are then moved, one lane step per cycle, into the register set of D1 or D2, so that lane j holds the forward vector captured by lane (j - r) mod M and the backward vector captured by lane (j + r) mod M. The ring wraps at lane M-1, never at the last lane of the engine. The rotation ends long before the next half-iteration of the same kind starts. The first iteration of a block starts every lane from zeros. The register sets of D1 and D2 are two alike banks, each an instance of ``alf_boundary_bank`` with its shift count, so that each bank can be laid out alone.
- Each block keeps one hard-decision buffer for all its iterations, and the two buffers alternate between blocks. Stability is found by comparing each bit with the value it overwrites. A block waits before ``eng_start`` only while both buffers hold results that the packer has not read, so the decode bound holds from ``eng_start``.
- One CRC unit checks the decoding block for early termination and is set up at ``eng_start``. It takes 128-bit beats, so the check of an iteration ends within the next half-iteration (see Hard decisions below). A second unit in the output stage takes the 64-bit output beats and computes the final status of each result.
- Each channel buffer has its own address generator, set up when the first row of its block arrives, so the setup overlaps the load.
- ``res.status`` is 0 when ``decoded`` is set, and the final status travels on the last hard-decision beat.

Hard decisions
~~~~~~~~~~~~~~

``alf_hd_store`` keeps the two decision buffers in flip-flops, each as four class arrays of K_max/(4L) rows of L lanes. The bit at local offset x of window j is held in lane j of class x mod 4 at row x div 4, which is where the D2 write network puts it. A quad is one row of the four classes, that is four consecutive bits of a window, and a window of N bits holds N/4 quads. The natural-order reader has one read port, which two users share:

=====================  =========  ==============  ===============  =====================================
User                   Beat       Quads per beat  Beats per block  Port
=====================  =========  ==============  ===============  =====================================
early-termination CRC  128 bits   32              K/128            taken for the whole check pass
output stage           64 bits    16              K/64             granted (``out_grant``) while no check reads
=====================  =========  ==============  ===============  =====================================

Each user has its own cursor, which holds the buffer, the row within the current window and one-hot lane selects for that window and the four windows after it. A beat takes the rest of the current window and then the first rows of the next ones. A window holds at least 8 quads, so a 32-quad beat never reaches past the fourth next window, and it takes at most 31, 23, 15 and 7 rows of the first to fourth next window. The output beat runs through the same datapath and keeps the low 64 bits of the 128, so it never reaches past the second next window. The cursor moves by 32 or 16 quads and compares its new position with all four window edges at once.

A read takes two cycles. In the first, the registered column selects pick the current window whole and the first rows of the next windows by an AND-OR over the array, and the first slot of each next window is found from the cursor. In the second, each source is aligned by one shifter and the quads are placed into the 128-bit read register. The output stage sees ``out_data_valid`` two cycles after the grant, as before.

The controller requests a check (``chk_req``) at the end of every D2 from the second iteration on, except the last one, when the job has early termination and a CRC. The check takes its buffer, waits for the CRC set-up, presets the register, reads K/128 beats and waits for the result. It is busy for at most K/128 + 6 cycles (assertion ``a_check_time``). The D1 that follows ends with the stop decision, and ``a_check_in_half`` asserts that the check is idle by then, so the controller never waits in ``B_WAIT``. This holds for both schedules:

- A pair half-iteration takes W + 24 cycles: W + 8 steps, two idle cycles in the middle and 14 cycles of pipeline (AGEN_LAT, the RAM read, BANK_NET_LAT and LANE_EXT_LAT of 11). With M <= 32, K/128 <= W/2, so the check ends at least W/2 + 18 cycles early.
- A triple half-iteration takes S + 20 cycles, with S = 18 + 2*ceil((N/2 - 16)/3), which is at least N/3 + 7. With M <= 32, K/128 = N*M/128 <= N/4, and N/4 + 6 is below N/3 + 27 for every N.

The tightest case is K = 1,024 with 32 lanes (N = 32), where the check is busy for 14 cycles of a triple half-iteration of 38. The table gives the check against both half-iterations at the largest K:

=======  =========  ===========  ======================  ========================
Lanes    K          Check busy   Pair half (W + 24)      Triple half (S + 20)
=======  =========  ===========  ======================  ========================
32       8,192      70           152                     114
4        8,192      70           1,048                   710
=======  =========  ===========  ======================  ========================

At 64 bits per beat the check of K = 8,192 with 32 lanes would be busy for 134 cycles, longer than a triple half-iteration. The controller also asserts at the start of simulation (``a_check_fits``) that every K of its configuration, in both codes, meets the pair half-iteration and, for a triple block, the triple half-iteration.

Decisions are written only in D2, and the check reads during the D1 that follows its request. The write network writes the decisions of the last D2 step in the first cycle of that D1, and the check's first read follows it, so the buffer under check is never written while it is read (``a_write_not_read``). The output stage reads only buffers of finished blocks and waits for its grant while a check reads, so its beats keep their order and content.

SISO lane
~~~~~~~~~

``alf_siso_lane`` has no memory. In every cycle it takes one step of its forward recursion and one step of its backward recursion. A step is a triple, a pair or a single of binary trellis steps (n = 3, 2 or 1), or one duo-binary couple, with the arithmetic of the algorithm specification, section Radix-8 steps. In binary mode the kind may change from one step to the next. The engine of this release presents pairs only. It ties ``fwd_kind`` and ``bwd_kind`` to STEP_PAIR, drives index 2 of the channel inputs with zero and leaves ``hd[2]`` unused. A pair with index 2 at zero gives exactly the metrics, extrinsic values and decisions of the radix-4 lane of release 1.3.

The table gives the forward ports. The backward ports are the same with the prefix ``bwd_``. Index 0 of every step input and output is the lowest offset of the step in both recursions, so the backward recursion takes index n-1 first. Section Duo-binary mode, SISO lane, gives the meaning of every index in both modes.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock and asynchronous active-low reset
   * - ``ext_scale``
     - in
     - logic [3:0]
     - extrinsic scale in eighths, stable while emit steps are in flight
   * - ``code_duo``
     - in
     - logic
     - 1 for a duo-binary step, taken with every step and constant within a recursion
   * - ``fwd_valid``
     - in
     - logic
     - a forward step is presented
   * - ``fwd_first``
     - in
     - logic
     - first step of a recursion, which starts from ``fwd_init``
   * - ``fwd_kind``
     - in
     - step_kind_e
     - kind of the step, STEP_PAIR in duo-binary mode
   * - ``fwd_init``
     - in
     - logic [NUM_STATES-1:0][SM_W-1:0]
     - start vector
   * - ``fwd_apri``
     - in
     - logic signed [SYM_N-1:0][LU_W-1:0]
     - a-priori values of the step
   * - ``fwd_lp``, ``fwd_ls``
     - in
     - logic signed [STEP_N-1:0][CH_W-1:0]
     - parity and systematic channel values of the step
   * - ``fwd_emit``
     - in
     - logic
     - the step is in the emitting half, only with ``fwd_valid``
   * - ``fwd_peer``
     - in
     - logic [NUM_STATES-1:0][SM_W-1:0]
     - with an emit step over the offsets [a, a+n), the metric that ``bwd_metric`` showed for the backward step over the same offsets (beta at a+n)
   * - ``fwd_metric``
     - out
     - logic [NUM_STATES-1:0][SM_W-1:0]
     - input metric of the step in progress, then the metric after the last step
   * - ``fwd_out_valid``
     - out
     - logic
     - extrinsic values and decisions of an emit step
   * - ``fwd_ext``
     - out
     - logic signed [SYM_N-1:0][EXT_W-1:0]
     - extrinsic values
   * - ``fwd_hd``
     - out
     - logic [STEP_N-1:0]
     - hard decisions

``bwd_peer`` with an emit step over [a, a+n) is alpha at a, the metric that ``fwd_metric`` showed for the forward step over the same offsets. The metrics are 12-bit modulo values, which the engine only stores and hands back.

The lane promises:

- ``fwd_metric`` shows, LANE_MET_LAT = 2 cycles after a forward step is presented, that step's input metric (alpha at its lowest offset). One cycle after the last step's input metric it shows the metric after the last step, and holds it until the next step. ``bwd_metric`` shows beta at the step's highest offset + 1 in the same way, and beta at the lowest offset after the last step.
- ``fwd_out_valid`` rises LANE_EXT_LAT = 11 cycles after an emit step is presented. In binary mode ``fwd_ext[t]`` is sat(e + ls) and ``fwd_hd[t]`` is 1 where L < 0, for the trellis steps t = 0 to n-1, and both are 0 for t >= n. The backward side is the same.
- Both latencies are the same for every kind and in both modes.
- Steps of consecutive recursions may be presented back to back, but then the final metric of the first is not shown. The emitting half must start at least one idle cycle after the storing half, so that the peer metric of its first step is available.

You must present steps that meet these rules, which the lane asserts on every step (``a_fwd_range``, ``a_bwd_range``, ``a_fwd_code_kept``, ``a_bwd_code_kept``):

- In binary mode every value at an index t >= n (``apri``, ``lp`` and ``ls``) is 0, and every Lu lies within 158.
- In duo-binary mode the kind is STEP_PAIR, ``lp[2]`` and ``ls[2]`` are 0, every E(z) lies within 127 and every Lu(z) formed from it within 189.
- In both modes ``lp`` and ``ls`` lie within 31, and every step has the mode of the first step of its recursion.
- Start vectors are settled, which ``a_init_settled`` checks on every load.

Pipeline
^^^^^^^^

Cycles are counted from the cycle in which a step is presented.

=======  ============================  ==================================================================================
Cycle    Part                          Work
=======  ============================  ==================================================================================
0        input logic                   Lu(z) of a couple and the sums lu + lp of every trellis step (Y + W of a couple), registered with lu, lp, ls, the mode, the kind, the start vector and the peer vector
1        ``alf_branch_r8``             64 path metrics and the mask of the kind, registered in the path register with the kind
2        ``alf_acs_r8``                the metric register holds the step's input metric and takes the metric after the step
2 to 6   ``alf_llr_r8``                soft output of an emit step, five stages
7 to 10  ``alf_ext_out``               extrinsic values and decisions, four stages, shown in cycle 11
=======  ============================  ==================================================================================

Branch unit
^^^^^^^^^^^

The branch unit holds the path metric of a step in ``path_metric[end][origin]`` (PM_W = 11 bits, signed) and the connectivity of its kind in ``path_valid[end][origin]``. It first forms the four one-step metrics of every trellis step and adds those of the first two steps into the 16 two-step metrics, which it extends by the third step for a triple. A triple takes at every position the sum of the three one-step metrics along the unique path from the origin to the end. A pair takes the radix-4 path metric of release 1.3, chosen per path by the mode between the binary branch and the couple edge of the path table (algorithm specification, section Radix-4 wiring). A single takes the one-step metric of its step. A position that the kind does not connect keeps the triple's metric, and its mask bit is 0.

The mask has all 64 bits set for a triple. A pair or a couple connects 32 positions, those whose end bit 0 equals origin bit 2, with the duo-binary states under their labels. A single connects 16, those whose end bits 1:0 equal origin bits 2:1. The mode and kind selects and both adders sit in front of the path register, so the loop through the metric register sees registered path metrics and mask bits only.

Add-compare-select loop
^^^^^^^^^^^^^^^^^^^^^^^

``alf_acs_r8`` is instantiated once for each recursion, with ``BACKWARD`` = 0 and 1.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock and asynchronous active-low reset, which only the assertions use
   * - ``code_duo``
     - in
     - logic
     - mode of the recursion, for the bound checks only
   * - ``kind``
     - in
     - step_kind_e
     - kind of the step whose path metrics are presented, for the bound checks only
   * - ``load``
     - in
     - logic
     - load ``init`` into the metric register, ahead of ``step_valid``
   * - ``init``
     - in
     - logic [NUM_STATES-1:0][SM_W-1:0]
     - start vector
   * - ``step_valid``
     - in
     - logic
     - take one step
   * - ``path_metric``
     - in
     - logic [NUM_STATES-1:0][NUM_STATES-1:0][PM_W-1:0]
     - path metric of every end and origin, signed
   * - ``path_valid``
     - in
     - logic [NUM_STATES-1:0][NUM_STATES-1:0]
     - 1 where the step has a path from the origin to the end
   * - ``metric``
     - out
     - logic [NUM_STATES-1:0][SM_W-1:0]
     - metric register

Forward, every end state e takes the largest of metric[s] + path_metric[e][s] over the origins s with ``path_valid[e][s]`` set. Backward, every origin s takes the largest of path_metric[e][s] + metric[e] over the ends e with ``path_valid[e][s]`` set. Each state therefore has eight candidates, one per source state. The unit compares all 28 pairs of candidates in parallel by the sign of their 12-bit modulo difference. A candidate is selected when its mask bit is set and, against every other candidate whose mask bit is set, it is at least as large when it has the lower source and strictly larger when it has the higher source. Exactly one candidate is selected, a tie goes to the lower source, and an AND-OR passes it to the metric register. The mask turns each term of the selection into an OR, which is the one gate level that it adds to the loop, and a masked candidate never wins, whatever its value.

Each unit loads the start vector into its metric register in the cycle in which the first path metrics of a recursion enter the path register, one cycle after the first step enters the lane. Its metric register therefore always holds the input metric of the step whose path metrics sit beside it, and it feeds the candidate adders, the soft-output unit and ``fwd_metric`` or ``bwd_metric`` directly. A first step that enters while the unit still takes the last step of the previous recursion overwrites that step's result, which the lane never shows.

Soft output
^^^^^^^^^^^

``alf_llr_r8`` forms the LLR of every trellis step of an emit step with the local SOVA of the algorithm specification (section Radix-8 steps, Soft output), in its exact form and merge order. It starts from the metric register, the peer vector and the path register, and takes five cycles for every kind in both modes.

=====  ===============================================================================================================
Stage  Work
=====  ===============================================================================================================
1      Takes alpha and beta relative to state 0, adds the origin metric, the path metric and the end metric of all 64 positions, and registers the 13-bit sums grouped by label, with one path from every origin in the wiring of the kind and mode
2      Reduces the eight sums of every label to two by compare-selects
3      Finishes the label maxima M(b) and merges the labels that differ in u_(n-1), keeping the larger metric, its bit and Delta as the reliability of that bit. L = M(0) - M(1) of a single and the symbol values M(z) - M(00) of a couple are taken here and carried to the end
4      Merges the nodes that differ in u_(n-2) (u_0 of a pair), updates the reliability of the last bit by Hagenauer's rule where the survivors' bits differ and by Battail's rule where they agree, and sets Delta as the reliability of u_(n-2). A pair ends here, and the signed difference of its merge is L(u0)
5      Merges the two nodes of a triple, updates both earlier bits, signs every reliability by the survivor's bit and registers the values of the kind in step order
=====  ===============================================================================================================

A pair uses the first two rounds on labels 0 to 3, and a single the first round on labels 0 and 1. On equal metrics a merge keeps the node with 0 in the bit that it separates. Reliabilities are 13-bit values and never exceed 5,038. A reliability that no merge has set yet is unbounded, and the merge order never adds Delta to it, so the unit holds only the reliabilities that the rounds have set and never forms the value 8,191. In the last merge both outcomes are formed with each reliability also negated, and the comparison of the merge picks one, so that no negation follows a comparison. A triple therefore takes the compare-selects that the specification counts, 56 for the label maxima, 7 for the merges and 4 reliability updates.

The extrinsic stage (``alf_ext_out``) removes Lu, scales and rounds, adds ls and saturates as in release 1.3, for three values, and decides ``hd[t]`` from the sign of L.

Assertions
^^^^^^^^^^

Beside the input rules above, these assertions run in every simulation of the lane.

=========================  ===============  ==================================================================================
Assertion                  Unit             Check
=========================  ===============  ==================================================================================
``a_mask_of_kind``         ``alf_acs_r8``   the mask is the connectivity of the kind, and a duo-binary recursion takes pairs only
``a_masked_never_wins``    ``alf_acs_r8``   every state selects exactly one candidate, and its mask bit is set
``a_next_largest``         ``alf_acs_r8``   no candidate with its mask bit set lies ahead of the selected one
``a_branch_close``         ``alf_acs_r8``   the path metrics with their mask bit set lie within 189 per trellis step (378 for a couple) of each other
``a_candidates_close``     ``alf_acs_r8``   those candidates lie within 1,512 of the selected one for a triple, 1,323 for a pair, 1,134 for a single and 1,512 for a couple
``a_init_settled``         ``alf_acs_r8``   a start vector spreads by at most 567 (756 in duo-binary mode)
``a_metric_spread``        ``alf_acs_r8``   the metric spreads by at most 567 (756) at the start and from three trellis steps (two couples) on, and by at most 945 (1,134) before
``a_metric_pair_bound``    ``alf_acs_r8``   every state pair meets its trellis-distance bound after every step (section Spread proof)
``a_relative_bound``       ``alf_llr_r8``   alpha and beta relative to state 0 lie within 945 (1,134)
``a_label_sum_bound``      ``alf_llr_r8``   the label sums of the kind lie within 2,457 (2,519 for a couple)
``a_value_bound``          ``alf_llr_r8``   every output value lies within 5,038
``a_fwd_ext_latency``      lane             ``fwd_out_valid`` rises exactly LANE_EXT_LAT cycles after an emit step, and likewise backward
=========================  ===============  ==================================================================================

Results
^^^^^^^

The released lane test drives pairs and couples with index 2 at zero and matches the model on every bit (``make -f dv/unit/lane/lane.mk lane-test``, 1,697,773 checks passed and none failed). The start from unknown state (``make -f dv/unit/lane/lane.mk lane-xstart``) draws pairs, triples and singles in binary mode and passes 16,277 checks. The engine tests (``make -f dv/unit/engine/engine.mk engine-test engine-test-32 engine-test-macro``) match the model on every bit, with 45, 65 and 45 results passed and none failed, and a half-iteration takes W + 24 cycles. The quick top-level test (``make -f dv/tb/tb.mk tb-test``) passes 9,234 checks, apart from the listed failure of ``cov_crc_miss``, and leaves one output signature from six initial states.

``make synth SYNTH_UNITS=lane`` gives the lane below, against 41,931 cells and 5,471 um\ :sup:`2` in release 1.3. The area is the synthesized cell area of each part.

=============================  ==========  =======================
Part                           Cells       Area (um\ :sup:`2`)
=============================  ==========  =======================
``alf_acs_r8``, forward        17,329      2,012.7
``alf_acs_r8``, backward       17,329      2,012.7
``alf_llr_r8``, forward        22,653      2,887.7
``alf_llr_r8``, backward       22,368      2,859.8
``alf_branch_r8``, forward     5,578       771.6
``alf_branch_r8``, backward    5,803       798.0
``alf_ext_out``, both          4,762       620.0
Lane registers and inputs      3,543       567.1
Lane                           99,365      12,529.5
=============================  ==========  =======================

The lane has 6,172 flip-flops. Its worst setup slack at the slow corner after placement is +195.7 ps, against +460.5 ps in release 1.3, on the forward recursion loop (19 levels). OpenSTA on the same placed netlist gives +215.8 ps for the backward loop and +252.8 ps for the first stage of the soft-output units. About 700 ps of the forward loop is a chain of four buffers on one metric register bit, which drives the candidate adders of every state, the relative vector of the soft-output unit and ``fwd_metric``.

The gate-level flows also run on the netlist of ``make synth``, given as ``LANE_NETLIST`` and ``LANE_SYNTH_NETLIST`` to ``dv/unit/lane/gate.mk``. The lane test passes on the flattened netlist of 313,131 gates (``lane-gate``, 148,653 checks, without the path metric checks), the start from unknown state passes on the platform's cell models (``lane-gate-xstart``, 16,277 checks), and ABC proves the netlist equivalent to the RTL (``lane-lec``) in 1,277 s on a machine shared with other runs, within the limit of 30 minutes that the flow sets.

Spread proof
^^^^^^^^^^^^

The spread bound of the algorithm specification is held by a bound per state pair. In binary mode the step spread is 189 per trellis step, and two states at trellis distance d differ by at most 189 (d + 2), which gives 567, 756 or 945. In duo-binary mode the step spread is 378 per couple, and two states at distance d differ by at most 378 (d + 1), which gives 756 or 1,134. The trellis distance is the least solution of d(x, x) = 0 and d(x, y) = 1 + max over the sources s of y of min over the sources r of x of d(r, s), where the sources are the predecessors for the forward recursion and the successors for the backward recursion, over one trellis step in binary mode and over one couple in duo-binary mode. ``trellis_distance`` of ``alf_lane_pkg`` computes the tables at elaboration, and ``pair_spread`` gives the bound of a pair in either mode. Because the pair bounds hold after every single trellis step, they hold at every boundary of a triple, a pair or a single.

Every simulation of the lane checks the pair bounds (``a_metric_pair_bound``), the spread after the first and later steps and the candidate bounds of each kind (``a_candidates_close``). The unbounded proof of release 1.3 covered the radix-4 units and was removed with them, and the proof of the radix-8 units is not yet decided (Known issues document).

Interleaver address generator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``alf_ilv_agen`` is set up once per block with ``setup_start``. Its setup inputs must stay stable until ``setup_done``, which rises within 64 cycles and stays high until the next setup. The window split comes from the job context, so the generator never derives it from K.

===============  ======  ==========  =====================================================
Port             Width   Direction   Use
===============  ======  ==========  =====================================================
``k``            14      in          K
``p``, ``s``     13      in          P and S(0) to S(3) of the parameter set
``code``         2       in          CODE of the parameter set, 0 or 1
``num_windows``  7       in          M of the job context (``windows``)
``win_steps``    14      in          W of the job context, radix-4 steps or couples
``windows``      WIN_W   out         M
``win_len``      14      out         N = 2W, in bits in both modes
``p_mod_m``      WIN_W   out         P mod M
===============  ======  ==========  =====================================================

WIN_W is the width of a lane count up to L. The generator asserts that M and W are those of ``job_windows`` and ``job_win_steps`` for K and CODE, and that P and S are below K/2 for CODE = 1. Its only arithmetic on signals is addition, subtraction, comparison and shifts, and a sequential divider during setup.

A half-iteration starts with ``hi_start`` together with the first ``adv``, and ``hi_d2`` is stable through it. It has W + 8 ``adv`` cycles. For ``adv`` cycle c (c = 0 to W+7), AGEN_LAT = 1 cycle later ``addr_valid`` is high with four addresses: port 0 for local offset 2c-16, port 1 for 2c-15, port 2 for 2t and port 3 for 2t+1, t = W+7-c. The offsets therefore run over -G to N+G-1, and the first eight cycles are the warm-up.

For an offset x, D1 gives class x mod 4, row (x mod N) div 4 and rotation M-1 for x < 0, 0 for 0 <= x < N and 1 for x >= N. That is the neighbouring window, one lane down or up. D2 gives, with v = pi(x mod K), rotation v div N, class (v mod N) mod 4 and row (v mod N) div 4, so the window of a warm-up position is carried in the rotation like any other. ``collision`` is high with an address set of D2 in which two ports share a class.

The trackers step by two offsets per ``adv``. In D2 the forward ones start at pi(K-16) and pi(K-15), and the backward ones at pi(N+14) and pi(N+15). The setup forms these from pi(0), pi(1), pi(-2) and pi(-1) with 16*P mod K, and moves the backward ones by P mod M windows (N*P is (P mod M)*N modulo K). Because G is a multiple of 4, the trackers step through the same phases of the pattern S as without the warm-up. Each tracker adds a step register, which every ``adv`` loads with the delta of the following step, so the mode and phase selects sit in front of that register and not in the tracker's own loop. Duo-binary mode changes only the loaded values and the order of the deltas (see Duo-binary mode, Extrinsic memories).

Bank network
~~~~~~~~~~~~

``alf_bank_net`` moves one row between the four class memories and the four ports with a rotation modulo M, with BANK_NET_LAT = 1 cycle of latency. A lane element is WIDTH bits wide, EXT_ELEM_W = 12 in both networks of the extrinsic memory and 1 in the hard-decision store. The network has no mode. A duo-binary couple passes as two elements on two ports with one rotation.

- Read (``WRITE`` = 0): ``in_data[c]`` is the row read from class memory c. ``out_data[p][j] = in_data[sel_cls[p]][(j + sel_rot[p]) mod M]`` for j < M, and 0 for j >= M.
- Write (``WRITE`` = 1): ``in_data[p][j]`` is lane j's value for port p. For the port p with ``sel_cls[p]`` = c, ``out_data[c][(j + sel_rot[p]) mod M] = in_data[p][j]`` and ``out_we[c]`` is set. If two ports select one class, the lower port number wins.

Parallel CRC
~~~~~~~~~~~~

``alf_crc_par`` checks a message of whole beats of DATA_W bits against a programmable polynomial of up to 24 bits. The engine builds its early-termination unit with DATA_W = 128 and the unit of its output stage with DATA_W = 64. Both widths follow the same timing rules:

==========================================  ==========================================
Event                                       Rule
==========================================  ==========================================
``cfg_ready`` after ``cfg_load``            within 80 cycles
``start`` before the first data beat        at least one cycle
``result_valid`` after the last beat        at most 4 cycles after the beat with ``data_last``
==========================================  ==========================================

Each ``data_valid`` beat carries DATA_W message bits, bit 0 first. ``result_pass`` is high when the register is zero (always, for length 0). A ``start`` in the cycle of a last beat presets the register after that beat is checked, so messages can follow each other without a gap.

The register is updated by a matrix of DATA_W columns, which the set-up builds DATA_W/64 columns per cycle, so the set-up takes 64 cycles at either width. The update is linear, so each beat is reduced through the matrix in the cycle it arrives and registered as a 24-bit sum. Only the 24 columns into which the register folds stay in the loop, and the loop therefore has the same depth at both widths. The 64-bit unit keeps the cycle timing of the released unit.

Scheduler
---------

``alf_sched`` keeps, per queue, a prefetch buffer of four descriptors, the checked jobs waiting for dispatch, a 16-entry reorder buffer indexed by dispatch sequence, and the completion ring state. The field checks that need no parameter set are made on the read data, and the checker takes one descriptor at a time for the rest, so the sequential GCD (at most 30 cycles) is shared by all queues. Completion records are written one at a time in ring order per queue. CQ_PROD advances and the completion event is raised only when the record's write response has returned. The event (``alf_cpl_event_t``) carries the queue, the status, the clip count and ``encode``, which is set for a job whose descriptor had OP = 2.

The checker takes a descriptor in four steps. In the first cycle it copies the named set and its rate entry into its snapshot register. In the second it evaluates every rule on the snapshot and registers the outcomes, together with M and W of the job (``job_windows`` and ``job_win_steps`` of K and CODE), and it starts the GCD of P and K. While the GCD runs, a shift-and-add loop forms the decode bound 2*I*(W + 24) + 40. When both are done, the snapshot with CODE, M and W is written into the snapshot store at the descriptor's slot, and the status goes to the slot. Dispatch copies CODE, M and W into ``code``, ``windows`` and ``win_steps`` of every job it builds, decode or encode, and a binary job gets the M and W that the released units derived from K.

Dispatch takes at most one job every two cycles, so every count and flag it changes is seen before the next choice. The head of each queue may leave when it has passed its checks and has a reorder entry and a completion slot, and then:

- a decode job needs an eligible engine, a free ``job`` register and no HARQ hazard;
- an encode job needs ``enc_job_ready`` high and a free ``enc_job`` register;
- a failed descriptor needs only the report path.

The lowest queue number among the heads that may leave is taken. A job takes three cycles from that choice to its port:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Action
   * - 0
     - The head leaves its queue and takes its reorder entry. A decode job that passed its checks takes its engine assignment. The slot is registered.
   * - 1
     - The descriptor store and the parameter-set snapshot are read at the registered slot, and a STORE job is added to the HARQ hazard table. A failed descriptor is loaded into the report register.
   * - 2
     - The job is built from the read data and loaded into ``job`` or ``enc_job``, and the reorder entry's descriptor fields are written.
   * - 3
     - ``job_valid`` or ``enc_job_valid`` is high, and a failed descriptor's report has been offered since cycle 2.

The RAMs are read from the registered slot, so the choice logic drives no RAM pin. A job in cycles 1 and 2 already holds its output register, which is free for a choice only when it is empty and no job of its kind is being built.

A reorder entry keeps its descriptor fields (TAG, K, DESC_INDEX and the operation) and its report (status, iterations and counts) in two RAMs, each with its own write port, and it is marked done by the report. The descriptor fields are written in cycle 2, and a report is written in the cycle after the arbiter takes it, from the arbiter's output register. The earliest report of an entry is that of a failed descriptor, which the arbiter can take in cycle 2 and which is then written in cycle 3. Every other report comes after the job has left its port in cycle 3. The report of an entry is therefore always written after its descriptor fields, never in the same cycle, and the record, which is read only once the entry is done, holds both. The assertion ``a_fields_before_report`` checks that every report finds the descriptor fields of its entry already written.

``enc_job`` carries an ``alf_job_t`` with ``engine`` 0 and the same fields as a decode job. ``enc_job_ready`` means that the encoder can take a job (see Job intake and ordering under Encoder), so an encode job does not wait in the scheduler's register behind a busy encoder.

The HARQ hazard table has sixteen entries, enough for two assigned jobs of every engine and one more in each packer, so that storing on every job does not hold back dispatch. Each holds the reorder entry and the HARQ_DST of a STORE job that passed its checks. The entry is written in cycle 1 and is seen by the compare from cycle 2 until the job's report. The job is added in cycle 1 from the dispatch stage. Its reorder entry comes from the registered queue and reorder index, and its STORE flag and HARQ_DST from the slot's HARQ fields, which are flip-flops and are read at the registered slot like the descriptor store. The slot is filled again only after a new descriptor read, so these fields still belong to the dispatched job in cycle 1. The dispatch choice therefore drives no register of the table.

Each queue head is compared with the table in every cycle. It is flagged when it has HARQ_COMBINE and its HARQ_SRC matches a valid entry, or has HARQ_STORE and its HARQ_DST matches a valid entry or the table is full. The hold of each head is a register. A head with HARQ_COMBINE or HARQ_STORE is held in the next cycle when it is flagged, when it is not yet checked or when a STORE job is added in this cycle, which is cycle 1 of that job's dispatch. The dispatch cycle itself does not hold the head that it uncovers, because no job is dispatched in cycle 1, and that head is compared in cycle 1. A HARQ head therefore waits at least one cycle after it reaches the front of its queue and at least two after every dispatch of a STORE job. A head with neither flag is never held, and neither is a head that failed its checks, which leaves through the report path and is not added to the table. The HARQ fields of a slot are written when its descriptor is fetched, before its check starts, so a slot that is still being checked at the front of its queue already shows its flags. A head that becomes checked at the front of its queue is therefore held in its first checked cycle, and a head uncovered by a dispatch is compared in cycle 1, so every head is compared at least once before it can leave. A released entry is seen one cycle late, which only delays the waiting job. The address compares use bits 63:6, as both addresses are 64-byte aligned by the checks. Assertions check that no job is dispatched in the cycle after a dispatch and that a held head is the head that was compared, unless a dispatch uncovered it. Another compares every dispatched head with the table and the entry being added.

Statistics
----------

``alf_stats`` sits inside ``alf_host_regs`` and owns the statistics registers and their shadows. It takes the completion event and one drop event from each stream (``llr_drop_event`` from rate recovery and ``bit_drop_event`` from the encoder) and applies them in the cycle they are presented. Each 64-bit counter is a 32-bit low word, a registered carry and a 32-bit high word. The low word adds its increment (1 or 2, or a clip count of up to 16 bits) in one cycle, and its carry out is added into the high word in the next cycle, so no path carries through more than 32 bits. The value of a counter is the high word plus the pending carry, followed by the low word. A read of the low word loads the shadow with that sum, which is the high word's own next value, so the pair read is exact. A clear zeroes the low word, the carry and the high word, and an update in the same cycle is then applied to zero. The shadow changes only on a read of its low word.

Rate recovery and loader
------------------------

``alf_rate_rec`` takes one 64-LLR beat per cycle. Its outstanding-request table holds up to 16 requests and is kept by the stream matcher below. The job's length plan is computed in a few cycles after intake and filled into the table, and a request is issued only once its plan is in. The matcher's items pass through the repetition combiner to the depuncturing pipeline, and both advance only while the group queue has room and the queue of packet owners can take one more job. The loader has two staging buffers of one block each, so one can be copied into an engine while the next fills. A staging buffer holds radix-4 step t of window w in bank (w + t) mod L, so one step of every window is read in one cycle. M and W are those of the job context, so a duo-binary block of 16 windows at 32 lanes is placed as 16 windows of W couples, and the p2 values of interleaved window v go to lane (P*v) mod M of that M.

A group first enters a one-entry input stage, which is free again in any cycle where its group is used up, so the loader accepts one group per cycle. The group ready is driven from flip-flops only: it is low exactly while a skid entry holds a group, and a group that arrives while the input stage is busy is parked there and moves into the input stage in the first cycle the stage is free, ahead of any new group. The ready therefore falls one cycle after the input stage stalls, which the skid entry absorbs, and the loader still takes one group per cycle while its input stage is used up every cycle. From the input stage, the chunk of the group that falls into the current window (at most L steps), the bank enables and the bank addresses are computed and registered together with the group's steps. The steps are rotated onto their banks and written in the next cycle. The copy of a block starts at the earliest in the second cycle after its end mark leaves the input stage, so it never reads a row before that row is written. Data groups wait in the input stage while both staging buffers hold finished blocks, but a failed end mark leaves it in the cycle after it arrives.

The copy side reads one row of every bank in a cycle, rotates it into window order in the next cycle, moves the p2 values to their lanes, and puts the row into a two-entry output queue that drives the ``ld_`` ports. The reads advance while the queue is not full, so ``ld_ready`` acts on the queue alone. A row is offered in the third cycle after its read, and the rows of a block follow each other without a gap.

Repetition combiner, scale and depuncturing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The length plan (``alf_rr_plan``) counts the kept values of every phase of the period twice, once in values and once in LLRs (REP times the values), and forms the packet length from the LLR count. Lengths are 17 bits wide, for packets of up to 98,304 LLRs. Every depuncturing field of the plan stays in values, and the plan carries ``rep_code`` on to the combiner. The plan still takes four cycles.

``alf_rr_rep`` adds each run of REP LLRs into one exact 10-bit value and collects REP input beats into one beat of 64 combined values. A phase counter numbers the beats of a group from 0 to REP - 1. Value v of a group is the sum of LLRs REP*v to REP*v + REP - 1 of the group, so each of the 64 value registers has one fixed source per REP and is written only in the phase that completes its run:

======  ===========================================  ==============================
REP     Source of value v                            Written in phase
======  ===========================================  ==============================
1       LLR v                                        0
2       sum of two LLRs of the beat                  v / 32
3       sum of three LLRs of the beat                3v / 64, or the next phase
4       sum of four LLRs of the beat                 v / 16
======  ===========================================  ==============================

At REP = 3 the runs of values 21 and 42 straddle a beat boundary. The head of such a run (LLR 63 of phase 0, or LLRs 62 and 63 of phase 1) is held in a carry register and added to the tail in the next phase. The combined beat leaves with the last phase, or with the good last beat of the packet, which carries (64 * phase + its LLRs) / REP values. The division by three is a multiply by 171 and a shift of 9, exact for every count up to 192. Values of a last partial group beyond that count are stale, and the scale forces them to 0 as before.

A failed end item leaves at once and clears the phase, so a partial run of a failed job is dropped with it, and the next job always starts in phase 0 (asserted). The first-item flag is held until the group that carries it leaves. The combiner registers every item before it combines it, because the item's plan is read from the plan table at the matcher's head slot, and REP from that read would otherwise steer all 64 value registers in the same cycle. At REP = 1 it passes one beat per cycle and adds two cycles of latency to the item path, and at REP = r it sends one beat for every r input beats. The pipeline after it is unchanged.

The scale multiplies the 10-bit value by the 8-bit LLR scale, in eight slices of eight values as before. Each product is registered as its low 10 bits, a flag for a product outside -512 to 511 and its sign. Such a product always clips, and every other product is exact in 10 bits, so the round and clip of the next stage give the same bits as from the full 19-bit product.

Position q of a group takes its values from beat index index(q) on, with index(q + 1) = index(q) + kept(q). An expansion network of eight shift stages moves the beat into 192 slots, three per position, largest shift first. Slot 3q + k is steered in every stage by its own distance to its source, 3q + 2 - index(q) plus the slots of position q before k that the position does not keep. These distances rise by 0 or 1 from one slot to the next, so no two values ever meet in one slot, and the slots that a position keeps get exactly the values of the wide multiplexer they replace.

The depuncturing pipeline (``alf_rr_depunct``) is divided along its stages into modules, each small enough to be laid out alone. The division adds no register and no cycle.

==================  =========================================================================
Module              Contents
==================  =========================================================================
``alf_rr_depunct``  Valid bits, flags, position state, clip and non-zero counts, stages 1 to 4
``alf_rr_scale``    Scale and clip of eight values, in step with stages 2 to 4
``alf_rr_expand``   Registers of stage 5 (kept counts, first indexes, values), the expansion
                    network, and the windows and kept counts of stage 6
``alf_rr_align``    Low six bits of the start of stage 6, the records and their rotation, the
                    rotated records of stage 7, and the open group with its merge
==================  =========================================================================

Stream matcher
~~~~~~~~~~~~~~

``alf_stream_match`` keeps the outstanding-request table of one input stream and matches its packets against it. Both streams use it, with the parameters below. Each user keeps the fields of an entry that only it needs in its own payload type, and the matcher stores the ID, the check word, the queue, the TAG, the length and the outcome.

================  ===================================  ======================================
Parameter         LLR stream (``alf_rate_rec``)        Bit stream (``alf_enc_match``)
================  ===================================  ======================================
``ENTRIES``       16                                   3, one per input buffer
``ITEMS``         64 LLRs per beat, TKEEP on TLAST     1 beat, TKEEP tied high
``LEN_W``         17 bits, REP times the kept LLRs     8 bits, K/64 beats
``LATE_ENTRIES``  4 kept failures                      4 kept failures
Payload           reorder entry, engine, HARQ flag     buffer, completion entry
``run``           group queue and owner queue room     always high
================  ===================================  ======================================

The table is a ring with five pointers in allocation order: alloc (job taken), fill (length known), issue (request handshake), head (oldest outstanding request) and free (retired, waiting to be reported). The pointers count modulo twice the table size, so a full table differs from an empty one. The request number beside the alloc pointer is 16 bits wide, and its low byte is the ID. The check word is 16 bits wide and is stored with the entry when the job is taken. Its low byte folds the reversed ID with the high byte of the request number, and its high byte is EPOCH (``check_word`` in ``alf_pkg``). A late packet of a failed request therefore never matches the request that takes its ID 256 requests later, and a packet of a request issued before a reset never matches a request of another EPOCH, because the check words differ. Rate recovery takes a job only while ``job_room`` is high, and the encoder relies on the bound of its buffers (see Job intake and ordering under Encoder). Both walk the retired entries with ``ret_valid`` and ``ret_ready``.

The table entries have no reset, so the check word, queue and tag of the request are zero while ``req_valid`` is low (``a_req_idle_zero``). The ID comes from a reset register and is not gated.

Every beat taken is written into the front register, or into the second register while the front one waits. The items of a TLAST beat (its TKEEP bits set) are counted as it is captured, and every beat records the issue pointer of its cycle, so it is matched only against requests that were outstanding when it arrived. In the next cycle the front register is classified: its TUSER is compared with the head entry and with every later outstanding entry, its item count with the items still owed (the length at the first beat of a packet, else a running count), and the outcome moves the packet state and retires the head. A TLAST beat is good only when it carries exactly the items owed and at least one. A TLAST beat with no TKEEP bit set therefore ends the packet with INPUT_SHORT, also when no item is owed, and so does a beat of another TUSER after the last item of a packet without TLAST. The classification starts from flip-flops only, and ``s_tready`` is a flip-flop too. It is low in every cycle in which the second register holds a beat, and in every cycle in which a ready cycle without a beat is owed while the front register holds a beat, so the second register never overflows and no idle cycle is lost. In steady state one beat is classified per cycle.

A beat of another TUSER that fails the head (INPUT_SHORT on a TUSER change, or INPUT_LABEL when it answers a later request) stays in the front register and is classified again in the next cycle against the new head. A beat that answers the k-th later request therefore fails the k older ones in k cycles, one at a time.

The timer follows the stream in order. Each beat and each ready cycle without a beat is one event. A ready cycle without a beat is owed in a flag until the front register is empty, which orders it behind the beats taken before it. A beat of the head's packet, an excused beat of a late packet (below), a retired head or an event without an outstanding request clears the timer, and a beat of another packet or an owed cycle adds one (a beat classified a second time adds nothing). A registered flag marks that the next count reaches INPUT_TIMEOUT. It is computed from the timer and the register value alone, and the timeout fires on that event. One event is classified per cycle, so the timer never steps by more than one, and the flag compares with greater-or-equal, so it is also set when INPUT_TIMEOUT is lowered below the count. An owed cycle is classified in the cycle after it at the earliest, while a new ready cycle without a beat can be owed in the same cycle. The timeout therefore reaches the items one cycle after its counted cycle, and a beat taken in that later cycle is already matched against the next request.

A beat that fails the head with its own status (INPUT_SHORT on a TUSER change, or INPUT_LABEL) is not a counted event, so when the flag is set it decides the status and the timeout does not fire. A drained beat is counted, and with the flag set it fires the timeout in the same classification as its drop. When an owed cycle reaches the limit while ``run`` is low, a timeout mark takes the place of a beat in the front register and fails the head once ``run`` returns, so the item that reports the failure is never lost.

Every beat that belongs to a job and every failure leaves as one item in the cycle it is classified, with its flags (first item of the job, data, good last beat, failed end) and its status. A failure before the packet starts, or a timeout, is an item without data. The bit stream writes its data items into the job's buffer and reports its failures from the retired entries. Rate recovery sends its items down the depuncturing pipeline and reports from the retired entries only the jobs without HARQ flags.

Late packets
^^^^^^^^^^^^

The matcher keeps the requests that failed with INPUT_TIMEOUT or INPUT_LABEL in a table of four entries, each with a valid bit, the 24-bit TUSER that the request's packet would carry (the ID and the 16-bit check word) and its planned length. The length is kept in items, as three fields computed from the head entry's length when the request fails: whether it is above zero, whether it is above one beat of items, and what is left after one beat. A late packet therefore needs no arithmetic in the cycle that finds it. A failure is written at a write pointer that steps through the four entries in turn, so the table holds exactly those of the last four kept failures whose late packet has not yet arrived. The fifth failure takes the slot of the first, whether or not that entry is still valid. A failure whose TUSER equals a valid entry (possible only after 65,536 requests under one EPOCH, or when software returns to an earlier EPOCH) clears that entry, so no TUSER is ever kept twice. Reset clears every valid bit.

A beat that matches neither the packet in progress, nor the head, nor a later outstanding request starts a drained packet, as before. Its TUSER is also compared with the four entries, in the same classification cycle and beside the head compare, from the front register and the table's flip-flops. On a hit the packet is a late packet: the drop is counted as for any drained packet, the entry's valid bit is cleared, and the remaining length is loaded into a late-packet counter with a flag that marks more excused beats to come. Every beat of the drained packet that is classified while the flag is set clears the timer, as a beat of the head's packet would, and steps the counter down by one beat of items. The flag is cleared when the counter runs out, at TLAST, and by any beat that is not part of that drained packet. Later beats of the packet, and every other drained packet, count as before. The head compare and the ordering of the classification come first, so a beat that answers an outstanding request is never taken as a late packet.

The late compare is one 24-bit comparison per entry, no deeper than the head compare, and its result enters the classification at the same point as the drop decision. The schedule is unchanged: a beat is captured in one cycle and classified in the next, one event per cycle, and the table is written at the end of the classification that fails a request, so the next classified event sees the new entry. The cases in which a late packet meets other events in one cycle are:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - First late beat taken in the cycle of the next request's handshake
     - The beat records the issue pointer of its cycle, which does not include the new request. It is matched without it, so if no other request is outstanding, it restarts no count. The new request's count starts in the cycle after the handshake, and each later excused beat restarts it.
   * - Late beat in what would be the INPUT_TIMEOUT-th counted cycle of the head
     - The beat is not a counted event, so the head does not time out and its count starts again, exactly as for a beat of its own packet in that cycle.
   * - Excess beat of a late packet, or a beat of another drained packet, in the INPUT_TIMEOUT-th counted cycle
     - The head times out in the same classification as the drained beat. Its entry is written at the write pointer, and the late packet's own entry, cleared when the packet started, is not affected. The packet goes on draining, and its later beats count for the next request.
   * - Timeout mark in the front register with a beat of the timed-out request behind it
     - The mark fails the head and writes its entry. The beat is classified in the next cycle against the written table, so it starts a late packet of that request.
   * - Beat of a kept TUSER while the head's packet is open
     - The beat ends the head's packet with INPUT_SHORT and is held. It is classified again in the next cycle, finds the kept entry and starts the late packet. The head's retirement has already cleared the timer, so the repeated classification changes no count.
   * - Beat of a kept TUSER after INPUT_LABEL
     - The beat that answers a later request fails the skipped head, whose entry is written in that classification. Only a later packet with the skipped request's TUSER is a late packet.
   * - Kept failure and late-packet start in one classification
     - This cannot happen with a planned length above zero, because the first late beat clears the timer and fails no request. A zero planned length is not excused, and if its drained beat then times the head out, the late entry is cleared and the new one written in the same cycle, the write taking precedence on its own slot.
   * - Fifth kept failure
     - It overwrites the entry at the write pointer, the oldest of the last four failures. A packet of the overwritten request that starts in the next classification or later is an ordinary drained packet.

The rule only clears the timer, and each excused beat can hold the oldest request for at most INPUT_TIMEOUT more cycles. The number of excused beats is bounded, because every excused beat belongs to a late packet that started on a valid entry, every entry is written by a kept failure, and a late packet excuses at most its planned length. Between two failures a request can therefore be held by at most the planned lengths of the four kept entries and the rest of one late packet in progress.

The matcher's proof shows, with two request entries, four kept entries, two items per beat and 4-bit lengths, that no valid TUSER is kept twice, that no more entries are valid than kept failures since reset (and never more than four), that an entry is written exactly when a request fails with INPUT_TIMEOUT or INPUT_LABEL, that the entry of a late packet is gone after its first beat, that a late packet excuses at most its planned length, and that a beat which starts a packet and matches an outstanding request becomes an item of it and is never taken as a late packet. The progress proof counts an excused beat like a beat of the head's packet, with the kept entries left free.

HARQ combiner
-------------

``alf_harq`` sits between the scheduler and rate recovery for jobs, and between rate recovery and the loader for position groups. It owns read client 1 (AXI ID 8), write client E+1 (AXI ID 9), reporter E+1 and the store outcome ports. It is split into five parts, which keep jobs in dispatch order.

==================  ====================================================================================
Part                Work
==================  ====================================================================================
``alf_harq_hdr``    job queue, header read and check, invalid header write, hand-over to rate recovery
``alf_harq_rd``     header and source read requests, read order queue, source buffer
``alf_harq_comb``   combine, position groups to the loader, end marks and reports
``alf_harq_quant``  rounding of the sums to 4-bit codes and packing of two cycles into one beat
``alf_harq_wr``     write buffer, header and sum write requests, write response routing
==================  ====================================================================================

Every buffer is counted in beats of its own format: a job has 3K/64 cycles of 64 values, an 8-bit buffer 3K/64 data beats and a 4-bit buffer 3K/128. The source format comes from the source header and travels with the job in ``harq_src_fmt``, and the destination format is HARQ_FMT, which the scheduler places in ``harq_fmt`` (0 when the job does not store).

==============================  =========  =============================================
Resource                        Size       Note
==============================  =========  =============================================
Job queue of the header stage   4 jobs     header reads and writes of all four in flight
Prefetch job queue              4 jobs     combining jobs handed to rate recovery
Source buffer                   256 beats  behind ``alf_ram_1r1w``
Write buffer                    32 beats   behind ``alf_ram_1r1w``
Read order queue                32         one entry per read request
Write order queues              16         one entry per write request, with a last flag
Store outcome queues            4 per      one entry per good storing job, reserved
                                engine     by its last sum request
Quantize stage                  1 cycle    64 sums, with the cycle index, COUNT and format
Code half                       64 codes   the first half of a 4-bit beat
==============================  =========  =============================================

The quantize stage adds 512 flip-flops of sums, 256 of codes and 64 rounders of 8-bit sums to the released combiner, and the combine stage gains eight copies of the half-beat phase, one level table per sum and a cycle counter. The source buffer, the write buffer and the queues keep their sizes in beats, so a 4-bit buffer takes half of their space per cycle of values.

Header stage
~~~~~~~~~~~~

A job is taken from the scheduler into the job queue when the queue has room. In the same cycle a combining job queues a one-beat read of its source header and a storing job a one-beat write of its invalid destination header, which holds only FORMAT = HARQ_FMT, so the header traffic of up to four jobs is in flight together. IDs 8 and 9 are not ordered, so a header write could overtake the header read of an older combining job whose source is this job's destination. To avoid this, the destination of a storing job is compared, when the job is taken, with the source of every header read that is queued or in flight. Its header write waits until the newest matching read has returned, and a write that matches none is issued at once. Header reads of other buffers never delay it.

The job at the head leaves when its header read has returned and its header write response has returned. A read error or a write error gives a BUS_ERROR report, a header with VALID = 0, another K, PSET or CODE than the job's, or FORMAT 2 or 3 gives a HARQ_MISMATCH report, and otherwise the job is handed to rate recovery with ``harq_count`` set and, for a combining job, ``harq_src_fmt`` set to bit 0 of FORMAT. A combining job is also queued for the source reads when it leaves, with its source beat count (3K/64 or 3K/128). A job without HARQ flags leaves as soon as it is at the head and rate recovery is ready.

Source reads
~~~~~~~~~~~~

Header reads go first. Source data is read from HARQ_SRC + 64 in requests that end on 16-beat (1 KB) boundaries, job after job, for all source beats of the job (3K/64 of an 8-bit source, 3K/128 of a 4-bit one). A request therefore holds at most 16 beats, only the first and last of a job are shorter, and the master never splits one at a 4 KB boundary, so each request takes one of the client's 16 bursts. A request is issued only when the source buffer has room for it, counting the beats that are requested and not yet consumed, so the read data is always accepted. With 256 beats, 16 requests are in flight, enough for one beat per cycle against a 200-cycle read latency. The source reads of the next job start as soon as it has left the header stage, while the current job is still combining.

Each combining job gets a sequence number when it is queued for its source reads, and the combine stage counts its combining jobs in the same order. A failing job in the combine stage cancels its reads with its sequence number. If the fetcher is on that job, it requests nothing more for it, and if the job has not reached the fetcher yet, the fetcher skips it when it comes. In the cycle of the cancel the fetcher loads no request for the job, and the combine stage records the beats of every request loaded for it before (none, some, or all of them if the fetcher has moved past it). It then consumes source beats without combining them until the beats combined and drained reach that count, so the next job starts on its own first beat. Both counts are in beats of the source's own format. A 4-bit beat of which only the first half was combined when the job fails has not been consumed, so the drain consumes it whole. A 4-bit beat that returned with an error fails the job at its first half, and that step consumes it, as an 8-bit beat with an error is consumed.

Combine
~~~~~~~

Every group and end mark from rate recovery first enters a two-entry input queue, so the job flags that select the sums start at a register next to the combine logic. A data group of a combining or storing job then takes three cycles. In cycle b (0 to 2) it uses values 64b to 64b+63 of the group (byte 3i+c of the group is value c of position i), adds the stored values of a combining job, passes 64 sums to the quantize stage for a storing job, and keeps clip6 of the sums. The group goes to the loader in its third cycle. Groups and end marks of a job without HARQ flags pass through the queue and one more register stage at one per cycle.

A cycle of an 8-bit source uses one whole source beat and consumes it. A 4-bit source beat serves two cycles: the first uses its low half (bytes 0 to 31, two values per byte, low nibble first) and leaves the beat in the source buffer, and the second uses the high half and consumes it. The stored value of a code is its level, and the code 0b1000 reads as 0. The half is bit 0 of the job's cycle counter, which counts from 0 at the first group of the job, so a beat can span the last cycle of one group and the first of the next. A job has 3K/64 cycles, an even number, so a good job always ends on a whole beat. Eight copies of the half, one-hot like the beat copies, select the nibbles of each eight sums, and the ``g_combine`` parts carry, beside the combine flag, a flag for a 4-bit source, which selects the level instead of the byte. The sum is sat8(stored + new) in both formats.

The decision to take a beat arrives late in the cycle, so it never enables a wide register. An entry of the input queue is written when the input is valid and the part has room by its own count, which is a flip-flop, and the combine stage's ready moves only the queue's read pointer and count. The queue's ready is the room of its ``u_flags`` part, and every part fills and empties in the same cycles. The queue is built from parts that each keep their own pointers and count, so that no pointer selects more than about 450 bits:

================================  =====  ==============================================================
Part                              Count  Contents
================================  =====  ==============================================================
``u_flags``                       1      end mark, fail, status, both HARQ flags, both formats and K,
                                         which decide the handshakes
``u_job``                         1      the rest of the job
``g_pos``                         8      eight positions each
``g_combine``                     8      the combine flag and the 4-bit source flag, each copy
                                         selecting the stored values of eight sums
================================  =====  ==============================================================

Every part is written and read in the same cycles as ``u_flags`` (assertions ``a_parts_step`` and ``a_parts_handshake``). Behind the queue, the registers of the first two beats load in every cycle of their beat, and the output group register in every cycle in which it is free, so only the output valid flag waits for the decision. Eight one-hot copies of the beat counter, one for each eight sums, select the values of each beat and enable the beat registers, and the counter itself drives only the decision.

Quantize stage
~~~~~~~~~~~~~~

``alf_harq_quant`` is a pipeline stage of its own between the combine stage and the write buffer. It registers the 64 sums of a storing cycle with the job's cycle index, the destination COUNT and HARQ_FMT. Its registers load whenever the stage can take a cycle, which depends on flip-flops only (its own valid flag, the format and half of the held cycle, and the room of the write buffer), and only the valid flag follows the combine stage's late step decision. In the next cycle an 8-bit destination writes the 64 sums as one beat into the write buffer. A 4-bit destination rounds each sum to a code in the same cycle:

1. The magnitude (seven bits, as a sum lies in -127..127) is compared with the seven levels L(1) to L(7) from the level table ``HARQ_LEVELS`` of ``alf_pkg``. The compares give the index m0 of the gap.
2. The offset from L(m0) is shifted left by 4 - log2(g(m0)), a constant for each gap, to give the position in sixteenths.
3. The position is compared with the dither d(v, c) of the value, a 4-bit XOR of bits of the value index v = 64 * cycle + j and of the COUNT term, and a larger position rounds up. The COUNT term is computed from COUNT as the stage loads and registered beside the sums, so its add is not on the rounding path. L(7) and above give index 7, and an index of 0 gives the code 0, without a sign.

The codes of the first cycle of a beat are held in a 256-bit register, and the second cycle writes {second codes, first codes} as one beat. A beat of sums, or the second half of a beat of codes, is written only when the write buffer has room (``room``). The write buffer decides its room a cycle ahead from its fill count and that cycle's write, so the room is a flip-flop, and a beat that leaves the buffer frees its entry for the room one cycle later. While it waits, the stage holds it and tells the combine stage that it has no room, which replaces the write buffer's room in the step. The first half never waits. The stage is busy while it holds a cycle or a first half, and the end logic waits for it: the last request of a good job is flushed only when the stage is empty, and a failing job's drop clears the stage, including a first half of codes that no second half will follow. A write into the buffer never meets the drop that rewinds it. Assertions check that the halves of a beat arrive in pairs (``a_half_pairs``, ``a_half_next``), that a sum never reads -128 (``a_sum_range``), and that every gap of the level table is a power of two of at most 16 (``a_levels``), so a change of the levels in ``alf_pkg`` that the shift cannot serve fails at once.

Write-back
~~~~~~~~~~

Sums are written from HARQ_DST + 64 on, and every sum request ends on a 1 KB boundary at the latest, so the master never splits one at 4 KB. A request that reaches the next boundary (16 beats, or fewer for the first request of a job) is issued as soon as its beats are in the write buffer, except the one that holds the last beat of the job. That request (1 to 16 beats) is issued only on the job's good end mark, and it is the only request of the job with the last flag (assertion ``a_last_whole``). So nothing is requested that might not be written, and a job that fails has no flagged request. The flagged request also waits until the store outcome queue of the job's engine has a free entry, and issuing it reserves that entry. Its response can return while the loader still holds the end mark, so the entry is reserved before the request leaves, never when the end mark leaves. A request is never issued ahead of its data, because the write data channel of the master is shared in request order, and a sum burst waiting for a stalled LLR stream would hold back every other writer. Header writes take priority over sum requests. The unit proof checks the boundary with ``a_sum_aligned``.

The write order queues send each response to the header stage or to the sum outcome. The errors of sum responses are collected in order, and the response of a flagged request closes the outcome of its job, which goes to the store outcome queue of the job's engine. A job that fails leaves no flagged request, and its collected errors are cleared when its end mark leaves, after all of its responses have returned.

End marks and reports
~~~~~~~~~~~~~~~~~~~~~

The good end mark of a storing job leaves as soon as the rest of its sums is requested. It does not wait for the write responses, and the next job's groups follow in the next cycle. The good end mark of a combining job has consumed every source beat of the job, because each cycle consumes one 8-bit beat or half of a 4-bit beat, and the job ends on a whole beat.

A job fails when its end mark from rate recovery has ``fail`` set, or when it consumes a source beat that returned with an error. The error bit travels with the beat through the source buffer, so a beat of a later job never fails the job in the combine stage. From that cycle on it cancels its source reads, drops its remaining groups and every sum not yet requested, and drains the source beats requested for it. Its end mark leaves with ``fail`` set once those beats are drained and every sum request in flight has its response, and the report leaves with it. Every source read of a failed job has then returned and every sum write has its response.

============================  ==========================  ======================  ===============================
End mark from rate recovery   Job in ``alf_harq``         End mark to the loader  Report
============================  ==========================  ======================  ===============================
good                          no source read error        good, counts unchanged  none, or BUS_ERROR by the packer
                                                                                  on a sum write error
good                          a source read error         ``fail`` set            BUS_ERROR
failed                        any                         ``fail`` set            the input status of the end mark
============================  ==========================  ======================  ===============================

An input failure decides the status over a bus error of the same job.

Output packer
-------------

Each engine has its own packer. It packs eight hard-decision beats into each 512-bit data beat, writes the data from OUT_ADDR + 64, then the header at OUT_ADDR, and reports to the scheduler when every write response has returned. Every data beat and the header go out as one-beat requests, each issued only when its beat is complete. The packer takes a data beat only every eight cycles, and a request issued ahead of its data would hold the shared write data channel, and the HARQ sums behind it, for that long. The result of a storing job is taken with its store outcome (see HARQ outcomes to the packers). An outcome with ``store_err`` set makes the job BUS_ERROR: the packer reads and drops its hard decisions, writes nothing and reports BUS_ERROR, also for a result with ``decoded`` clear.

A decoded storing job with a clean outcome enters the four-entry commit queue once both responses of its output have returned without error, and otherwise reports BUS_ERROR. Whenever the packer is between results, also while it is idle, it writes the destination HARQ header (VALID = 1, K, PSET, COUNT = ``harq_count``, FORMAT = ``harq_fmt``, CODE = ``code``) of every job in the commit queue that has not been written, oldest first, before it takes the next result. It reports each job after the response of its commit. The commit write follows the responses of its own output, not the output of later jobs, so the packer takes the next result while the previous job waits for its responses and its commit. It takes a new result only while fewer than four decoded storing jobs with a clean outcome are between their result and their report. This keeps the commit queue from filling while a response that would free it is still queued behind another job's response. Reports of one packer can therefore leave out of result order, each after every write of its job has its response.

Encoder
-------

``alf_encoder`` sits beside the decode path. It takes encode jobs from the scheduler's encode port, reads each block from the bit stream into one of three input buffers, runs two passes over it at 32 trellis steps (16 duo-binary couples) per cycle per constituent, and repeats every coded bit REP times on its way to the coded stream. A block moves through three stages, each on its own buffer, so up to three blocks are in the encoder at once:

========  =========================================  =========================
Stage     Work                                       Cycles at K = 8,192
========  =========================================  =========================
Load      bit stream into the buffer, pass 1 of      128 (one beat per cycle)
          the first constituent on the fly
Pass 1    pass 1 of the second constituent           256 + 4
Pass 2    both constituents from their circulation   256 + 1 + 8
          states, puncturing and packing
========  =========================================  =========================

Pass 1 of one block overlaps pass 2 of the previous one, and the next block loads meanwhile, so in steady state a block leaves every K/32 + 1 cycles, unless the coded stream needs more beats than that for the block. A block of C kept bits takes ceil(REP*C/128) beats, one per cycle at most. The encoder unit test measures back-to-back K = 8,192 blocks with a full-rate bit source and no coded-stream backpressure (``make -f dv/unit/enc/enc.mk enc-test``):

==========  ===  ==================  =============  ============  ==================
Masks       REP  Cycles per block    Gb/s, 533 MHz  Stream bound  12 Gb/s target
==========  ===  ==================  =============  ============  ==================
R = 1/3     1    257                 16.99          22.74 Gb/s    met
R = 8/9     1    257                 16.99          60.64 Gb/s    met
R = 1/3     2    384                 11.37          11.37 Gb/s    not met
R = 1/3     4    768                 5.69           5.69 Gb/s     not met
==========  ===  ==================  =============  ============  ==================

The stream bound is the 128-bit port at one beat per cycle, 68.2 Gb/s times the code rate K/(REP*C). At REP = 1 the encoder needs 257 of the budget of 364 cycles (12 Gb/s). At REP = 2 and 4 on the 1/3 masks the port is busy in every cycle, so the encoder runs at the stream bound, and no encoder can meet 12 Gb/s at a code rate below 0.176 on this port.

Job intake and ordering
~~~~~~~~~~~~~~~~~~~~~~~

``job_ready`` is high when one of the three buffers is free and the eight-entry completion table has room. A job holds its buffer from intake until pass 2 has issued its last chunk or, if its input fails, until the failure and the end of its interleaver setup. It holds its request entry only until its input completes or fails, and the entry is freed no later than the buffer. The request table therefore has three entries, one per buffer, and needs no room check of its own. The assertion ``a_table_bound`` of ``alf_enc_match`` checks that a job is pushed only while fewer than three entries are in use. It holds its completion entry until the scheduler accepts its report. Intake therefore stalls in exactly two cases:

- all three buffers are held by blocks that are loading, waiting for or in pass 1, or in pass 2, which waits for room on the coded stream;
- eight jobs have been taken and not reported. Since at most three of them hold a buffer, the rest are jobs that failed (ILV_COLLISION or an input status) or good jobs whose beats are still in the output queue, all waiting to report behind an older job that has not sent its last beat.

Intake cannot deadlock with the scheduler's dispatch, because no hold above waits for another job to be dispatched. Every input ends by its last beat, a failure or the timeout, pass 2 moves whenever the coded stream takes beats, and the scheduler's report arbiter grants every waiting reporter in turn, into the reorder-buffer entry reserved at dispatch, whatever the state of dispatch. The scheduler raises ``enc_job_valid`` only after it has seen ``job_ready`` high, and only the encoder's own intake lowers ``job_ready``, so an encode job never waits in the scheduler's register. A queue whose head waits for the encoder holds back only its own later descriptors.

Every job taken gets the next entry of the completion table, which reports strictly in intake order. A job whose permutation is not contention-free is marked ILV_COLLISION in its entry at once and gets no buffer and no request. This intake test is a backstop, because the descriptor checker fails such a job in both codes before it is dispatched. Every other job takes the lowest free buffer, and its job fields are kept with the buffer. An input failure marks the entry with its status and frees the buffer. A good job's entry is marked OK when its beat with ``m_tlast`` is accepted. The head entry is reported when it is marked. The encoder is reporter E + 2, and its reports have ``engine_valid`` clear.

Bit stream
~~~~~~~~~~

``alf_enc_match`` instantiates the stream matcher (see Stream matcher under Rate recovery and loader) for 64-bit beats without TKEEP, with a length of K/64 beats and three entries. Its payload holds the buffer number and the completion entry of each request. The matcher issues the requests in intake order, and only its data items are written into the job's buffer, at a row that counts from 0 at the first beat of the packet. The beat that gives INPUT_LONG is a failure item without data, so no row at or past K/64 is written, which assertion ``a_row_no_wrap`` checks at K = 8,192. A failed request is reported from the retired entries in the cycle it reaches them, and a good one leaves without a report. ``run`` is tied high, so ``s_bit_tready`` is lowered only for a beat that is classified again. The stream is never held back by the encoder itself, because a request exists only for a job that already owns a buffer.

Input buffers
~~~~~~~~~~~~~

Each buffer holds K_MAX bits in two copies, which are written together by every beat (design-review finding DR-7):

- the natural copy, one 64-bit word per beat, read 32 bits at a time by pass 2 for the systematic bits and the first constituent;
- the interleaved copy, 32 banks of K_MAX/64 words of two bits. Bit i is in bank i mod 32, word i div 64, bit (i div 32) mod 2. One beat writes one word of every bank.

The interleaved addresses of steps 32c to 32c+31 are pi(32c + t) = (pi(t) + 32*B(c)) mod K with B(c) = (c*P) mod (K/32), because 32c + t and t have the same residue mod 4. Their bank is pi(t) mod 32, which differs for every t of a contention-free permutation, so each bank serves exactly one step per cycle. Bank b reads its bit at bank row (h(b) + B(c)) mod (K/32), where h(b) = pi(t) div 32 for the step t that maps to bank b. A setup unit computes pi(t) for t = 0..31 once per job, one t per cycle with the running sum P*t mod K, and fills the per-buffer tables h(b) and bank(t), together with P mod (K/32). Everything after setup uses additions and compares only: B(c) grows by P mod (K/32) per chunk with one conditional subtraction, and every bank adds B(c) to its h(b) with one more. A 32-to-32 crossbar with static selects then puts the bank outputs into step order.

Constituent encoders
~~~~~~~~~~~~~~~~~~~~

The constituent code is linear, so 32 steps are computed in look-ahead form. With A the zero-input state transition, the state after a chunk is S' = A^32 S xor F u, and the parity of step t is p(t) = H(t) S xor G(t) u, where F, G(t) and H(t) are constant bit matrices built at elaboration from the algorithm specification's trellis, one set per code (see Duo-binary mode). G(t) u is a balanced XOR tree of at most 32 inputs and is registered a cycle before the state recursion, so the loop through the state register is one matrix of three bits plus one XOR. Pass 1 of the first constituent uses the same form with 64 steps per beat while the block loads. Pass 1 of the second constituent reads 32 interleaved bits per cycle. Both start from state 0 and leave the final states Z1 and Z2 with the buffer.

The circulation state C = (I xor A^K)^-1 Z depends only on K mod 7 and Z, because A^7 = I. It comes from a 6-by-8 constant table of the code, built at elaboration by searching the eight states for the one that solves the equation. K mod 7 is the sum of the octal digits of K, reduced twice. Pass 2 starts both constituents from their circulation states.

Puncturing and packing
~~~~~~~~~~~~~~~~~~~~~~

Pass 2 produces 32 positions per cycle, 96 mother bits in transmission order. The keep masks of the chunk come from the job's masks repeated to 48 phases and read from the chunk's phase, which grows by 32 mod T per chunk. A prefix count of the kept bits gives each bit's place, and a compaction network of seven shift stages (1 to 64) packs the kept bits to the bottom. A 256-bit accumulator appends them and emits a 128-bit beat whenever it holds 128 bits. After the last chunk of a block, one flush cycle emits the remaining bits with their count and ``m_tlast``, or marks the last full beat when nothing remains.

The coded stream sits behind a FIFO of 16 beats. Pass 2 issues a chunk only when the FIFO has room for every chunk still in its pipeline, because no chunk emits more than one beat. Backpressure therefore stops pass 2 at its issue stage, and nothing behind the issue stage stalls.

Repetition
~~~~~~~~~~

``alf_enc_repeat`` sits between the FIFO and the port. Pass 2 packs each kept bit once, and every FIFO entry carries the REP of its job (``rep_code``, REP - 1) beside its tag and completion entry. REP must travel with the entry, because pass 2 releases a buffer after its last chunk, and the next job in that buffer, with its own REP, can be taken while the beats of the first job still wait in the FIFO.

A FIFO beat of c bits (128 for every beat but the last of a block) leaves as REP*c bits in ceil(REP*c/128) port beats, and port beat r of it carries FIFO bit floor((128r + k)/REP) in bit k. The repeater keeps only r, a 2-bit count. The ten pairs of REP and r each have a fixed wiring, and bit k of the port is an AND-OR of the ten FIFO bits that they select, enabled by the REP of the head entry and r, so no shifter is involved. Pass 2 forms REP*c when it pushes a beat, from its fill count and REP with a shift or one add, and stores the last r of the beat (``last_phase``) and the count REP*c mod 128 in the entry. The last port beat pops the FIFO beat, carries TLAST when the FIFO beat has it, and carries that count (0 for 128). The product is formed ahead of the FIFO because behind it, on the head of the FIFO, it missed timing by 52.2 ps after placement, on the path from the FIFO read pointer through the product and the TLAST compare to the completion marks. Bits beyond c of a last FIFO beat are 0, so bits beyond the count of the last port beat are 0 as well.

The repeater adds no register. ``m_tvalid`` is the FIFO's output valid, and at REP = 1 the port shows the head of the FIFO as before, so every beat leaves in the same cycle as in release 1.0. The port handshakes of the released encoder unit test (seed 1, every job at REP = 1) were traced on release 1.0 and on this design, and the two traces are the same cycle by cycle. The FIFO drains one entry per REP port beats, which holds back pass 2 through the room check above exactly as coded-stream backpressure does, and nothing else stalls. The FIFO holds up to 16*REP port beats, enough to keep the port busy across the block boundaries of pass 2.

With the product ahead of the FIFO, ``make synth SYNTH_UNITS=enc`` gives +219.7 ps of setup slack after placement at the slow corner, on a path from the job port into the bit-stream matcher's request number (19 levels). The worst path through the repeater runs from the FIFO read pointer through the head's read select and the wiring select to ``m_tdata`` (+312.3 ps, 16 levels, against the 20 % output delay). The encoder has 201,262 cells and 28,441 um\ :sup:`2`, of which the repeater is 740 cells. With the coded stream payload zeroed while the FIFO is empty (see Reset below), the unit has +210.2 ps on a path of the same kind (from the job port into the matcher's request number, 22 levels), the repeater path has +313.4 ps (18 levels), and the encoder has 202,043 cells and 28,552 um\ :sup:`2`, of which the repeater is 862 cells.

Pass 2 asserts that the stored fields give REP*c for the bit count c of the packer (``a_last_count``, ``a_full_count``). The repeater asserts that a held port beat is stable (``a_port_stable``), that every FIFO beat leaves in exactly ceil(REP*c/128) port beats carrying REP*c bits in all (``a_beats_per_fifo_beat``), and that a FIFO beat gives exactly one TLAST if it is the last of its block and none otherwise (``a_one_last_per_fifo_beat``). Pass 2 already asserts one last FIFO beat per block (``a_one_last``), so the two give TLAST exactly once per block.

Reset
~~~~~

The encoder abandons every job on reset. ``job_ready``, ``req_valid``, ``s_tready``, ``m_tvalid`` and ``rep_valid`` are low during reset and in the first cycle after it.

The output FIFO has no reset. The repeater therefore enables its ten wiring selects, TLAST, the count and the tag with the FIFO's output valid, so the coded stream payload is zero whenever ``m_tvalid`` is low (``a_idle_zero``). The valid joins the existing AND of each wiring select, so ``m_tdata`` has no extra gate level.

Duo-binary mode
---------------

A duo-binary job travels through the same units as a binary one. The checker copies CODE from the parameter-set snapshot into the job context and fills its window count ``windows`` (M) and its steps per window ``win_steps`` (W) with ``job_windows`` and ``job_win_steps`` of ``alf_pkg``, which apply the halving rule of the algorithm specification. Every later unit that needs M or W takes them from the context (the loader's placement, the channel buffers, the engine controller, the address generator's setup, the natural-order reader and the output stage, the decode bound and the lead-time rule), so a block never finds them from K alone. A binary job gets the values that the released units computed from K.

Checks
~~~~~~

The checker evaluates the rules that depend on CODE and the permutation rules in its second cycle, with the other checks on the snapshot, and registers each outcome beside the set flag, so a descriptor takes no extra cycle. The rules and the status that each one gives are:

===================================================================  ===============
Rule on the snapshot                                                 Status
===================================================================  ===============
CODE = 1 and ``duo_k_invalid`` of K, L and the largest K             K_INVALID
CODE 2 or 3                                                          PSET_INVALID
CODE = 1 and P or an S(l) not below K/2                              PSET_INVALID
(P*l + S(l)) mod 4 not one to one over l = 0..3, with CODE 0 or 1    ILV_COLLISION
CODE = 1 and S(0), S(3) or S(1), S(2) of different parity            ILV_COLLISION
===================================================================  ===============

The first failure in the order K_INVALID, PSET_INVALID, ILV_COLLISION gives the status, behind the field and K checks that the fetch stage made on the read data. A set that breaks the mod-4 rule and also fails a parameter-set check therefore gives PSET_INVALID. The K rule reads CODE even when the set fails a later check. The residues are formed from the low two bits of P and S with 2-bit adds, in the same logic for both codes. A job that fails any of these rules completes like every failed descriptor, with no engine, no input request and no HARQ access, and this holds for decode and encode descriptors alike.

The mod-4 rule is tested for both codes because it is the precondition of the engine's bank schedule in both (Code and fixed-point algorithm document, sections Interleaver and Radix-8 steps). The engine's run-time collision detector and the encoder's intake test stay as backstops, and neither fires for an accepted job. A binary step of the engine touches all four residues of the pattern S, which the mod-4 rule sends to four different classes, and in duo-binary mode the detector fires exactly when the parity rule fails (see Extrinsic memories below). The assertion ``a_accepted_contention_free`` recomputes both rules in integer arithmetic for every descriptor that passes, and ``a_collision_only_on_rule`` checks that ILV_COLLISION is given only when a rule fails and every earlier check has passed.

SISO lane
~~~~~~~~~

The lane takes ``code_duo`` with every step and carries it along with it. Every step of one recursion must have the mode of its first step (assertions ``a_fwd_code_kept`` and ``a_bwd_code_kept``), which the engine meets by holding the mode stable through a half-iteration. A duo-binary step is always of kind STEP_PAIR. The step inputs and outputs mean, index by index:

=========  ===============================================  ===============================================
Port       Binary mode                                      Duo-binary mode
=========  ===============================================  ===============================================
apri[t]    Lu of trellis step t (E + ys in D1)              E(01), E(10) and E(11) as read, after the swap
lp[t]      parity of trellis step t                         Y, W and 0
ls[t]      ys of trellis step t in D1, 0 in D2              ys of A and of B in D1, 0 in D2, and 0
ext[t]     sat(e + ls) of trellis step t                    sat(e(z) + Ls(z)) for z = 01, 10 and 11
hd[t]      1 where L < 0 for trellis step t                 A and B of the decided symbol, before any swap, and 0
=========  ===============================================  ===============================================

In binary mode every index t >= n of a step of n trellis steps is 0, at the inputs and at the outputs.

In duo-binary mode the lane forms Ls(z) from ``ls`` and Lu(z) = E(z) + Ls(z) itself, ahead of its input register. Behind that register the branch unit forms the path metrics of a pair, each chosen by the mode from the binary branch of the path or the duo-binary edge of the path table, and registers them for both add-compare-select units. The mode select sits in front of that register, so the loop through the metric register gains no gate. The add-compare-select units keep their wiring in both modes and hold the duo-binary states under their labels phi(s), so ``fwd_metric``, ``bwd_metric``, the start vectors and the peer vectors are label-indexed in duo-binary mode.

The soft-output unit groups the path sums of a couple by symbol, with one edge from every origin label, and forms the four symbol maxima as the label maxima of a pair. It takes the three symbol values L(z) = M(z) - M(00) from them in its third stage and skips the label merges. The extrinsic stage removes Lu(z), scales and rounds as in binary mode, adds Ls(z) and saturates. The hard decision is the symbol with the largest value, with L(00) = 0 and a tie going to the first of 00, 01, 10 and 11, and ``hd`` gives its A and B. LANE_MET_LAT and LANE_EXT_LAT are the same in both modes.

The spread assertions of the add-compare-select units and the soft-output units take the bounds of the recursion's mode (see Spread proof and the assertions of section Decoder engine, SISO lane).

Extrinsic memories
~~~~~~~~~~~~~~~~~~

Every element of the class memories, the a-priori reuse memory and both bank networks widens from 8 to EXT_ELEM_W = 12 bits per window, so a class row is 384 bits with 32 lanes. Binary mode uses bits 7:0 of an element and writes bits 11:8 as 0. A duo-binary couple keeps its three values as one 24-bit word, E(01) in bits 7:0, E(10) in bits 15:8 and E(11) in bits 23:16. Its low 12 bits sit in the class memory of the couple's A bit and its high 12 bits in that of its B bit, at the row of those bits, so couple x of a window uses classes 2(x mod 2) and 2(x mod 2) + 1 and row x div 2, exactly the addresses of its bits 2x and 2x + 1 in binary mode. D1 therefore needs no new addressing.

``alf_ext_mem`` keeps its ports and timing, with 12-bit elements on both data ports:

================  ==========================  =========================================================
Port              Width                       Use
================  ==========================  =========================================================
``apr_data``      4 x L x EXT_ELEM_W          a-priori elements at the lane stage, ports 0 and 1 forward
``wr_data``       4 x L x EXT_ELEM_W          extrinsic elements at the write-back
================  ==========================  =========================================================

The engine joins a forward couple from ports 0 (low half) and 1 (high half), and a backward couple from ports 2 and 3, and splits the lane's values the same way for the write-back. The RAM wrapper maps a 384-bit class row onto two ``fakeram7_64x256`` macros side by side, with the top 128 bits of the second one unused, and the 1,536-bit reuse row onto six. The memory therefore holds 14 macros instead of 8. The platform has no 64-word macro of 128 bits, and the wrapper keeps tiling with one macro type.

In D2 the address generator works on couples: for the forward couple it gives both halves (ports 0 and 1) one rotation and one row from pi(x) of the couple interleaver over K/2, and for the backward couple the same on ports 2 and 3. Each tracker holds twice its couple position, which is the bit offset of the couple's A half in the window, and the B tracker of each pair runs one offset above it, so the class, row and rotation outputs are formed exactly as in binary mode. The setup loads the forward start 2*S(0) - 16*P, the backward start 2*P*(W+7) + 2*S(3) (formed as 14*P + 2*S(3) and then moved by P mod M windows like a binary start) and the four deltas 2*(P + S((l+1) mod 4) - S(l)), all modulo K. The forward pair adds the deltas in the order l = 0, 1, 2, 3, and the backward pair, which walks down, subtracts them in the order 2, 1, 0, 3, one per ``adv``.

The collision detector flags two ports on one class as before, which in duo-binary mode happens exactly when the two couples share a parity. The interleaved couple index has the parity of the local offset x, because W is a multiple of 4, so the swap of 01 and 10 on an even couple is the same for every lane in a cycle. The address generator has no swap output, because the engine knows x from its own schedule: in ``adv`` cycle c the forward couple c - 8 is even for even c, and the backward couple W + 7 - c is even for odd c. The engine applies the swap to the 24-bit word between the read network and the lane, and to the lane's extrinsic values and hard decisions between the lane and the write network and the hard-decision store. Stale values of the previous block are masked in the first iteration in both modes, as released: the mask zeroes whole rows of the read network, all 12 bits of every element, so a duo-binary block never sees the high bits that a previous block left.

The interleaver unit test (``make -f dv/unit/ilv/ilv.mk ilv-test``) checks every address set of D1 and D2 against the couple interleaver computed from its formula, and against the reference model's, at K = 128, 384, 640, 896, 1,024, 1,152, 1,920, 3,968 and 8,192 and on twelve random permutations, with 32 and with 4 lanes. These include the 16-window blocks and W = 128 couples (64 rows) with 32 lanes. It also checks the collision flag of every D2 set for sets that break the parity rule, and round trips of split couples through both bank networks.

Hard decisions
~~~~~~~~~~~~~~

The two bits of a couple go to the hard-decision store at the addresses of bits 2x and 2x + 1 with the couple's rotation. On an even interleaved couple they are swapped back before the write network, with the same step-parity select as the extrinsic values, so the store never holds an interleaved A and B. The stable compare uses the swapped bits, so it compares the decided A and B of each natural couple with those of the previous iteration. The natural-order reader, both CRC units and the output stage see K bits in natural order as in binary mode, and both cursors of the reader step through W/2 rows per window of the block's own W.

Encoder
~~~~~~~

A duo-binary job takes the same stages, buffers and cycle counts as a binary one. A chunk of 32 bits holds 16 couples and a beat holds 32, so each constituent encodes 16 couples a cycle, and pass 1 of the first constituent encodes 32 couples a beat while the block loads. The code is kept in the buffer's context (``duo`` in ``alf_enc_ctx_t``) and travels as a register bit with every beat of the load stage, every chunk of pass 1 and every item of pass 2. In each stage that bit selects between the binary and the duo-binary look-ahead matrices, both built at elaboration from the trellis of their code. Blocks of the two codes therefore follow each other in every stage without a gap. The select adds at most one gate level to each three-bit state loop (load stage, pass 1 and pass 2), because every select of the matrices is a register bit of its stage.

Both bits of a couple lie in one chunk, because a chunk starts at an even bit. Note that the duo-binary G(t) of the first bit of a couple has a 1 at bit t + 1, because Y of couple j depends on B(j), the bit after it.

The duo-binary circulation state comes from a second 6-by-8 table, built by the same search over the couple trellis and indexed by (K/2) mod 7, which intake forms from the octal digits of K/2. Pass 2 asserts that both constituents end every block in the state they started from (``a_circular``), in both codes.

Couple j is made of bits 2j and 2j + 1, so it sits in the bank pair 2q and 2q + 1 with q = j mod 16, at bank row j div 16. Chunk c of the second constituent holds the interleaved couples x = 16c + t for t = 0 to 15. Because 16c + t and t have the same residue mod 4,

    pi(16c + t) = (pi(t) + 16*B(c)) mod K/2, with B(c) = (c*P) mod (K/32)

Couple t of every chunk therefore reads the bank pair q(t) = pi(t) mod 16 at bank row (h(q) + B(c)) mod (K/32), where h(q) = pi(t) div 16. B(c) and the row arithmetic are those of binary mode, and the interleaved read is unchanged.

The released rule, (P*l + S(l)) mod 4 one to one over l = 0..3, keeps the banks free of conflicts. With t = 4a + l, pi(t) mod 16 = (4Pa + P*l + S(l)) mod 16. Its residue mod 4 is (P*l + S(l)) mod 4, which is different for each l, and for one l the four values of a give four different 4Pa mod 16, because P is odd. The 16 couples of a chunk therefore use 16 different bank pairs, and every bank serves one bit a cycle. The same argument over a = 0 to 7 gives the 32 different banks of binary mode.

For a duo-binary job the setup unit steps through the couples t = 0 to 15 with the running sum P*t mod K/2, which takes 16 cycles instead of 32 and stays hidden behind the load. Each couple writes h(q) into the row offsets of both banks of its pair and sets the crossbar selects of its two bits. For an even t the A bit of the interleaved couple is read from bank 2q + 1 and the B bit from bank 2q, which is the swap of A and B on even couples. The couple 16c + t has the parity of t, so the swap is fixed for each crossbar output.

The descriptor checker tests every job against the mod-4 rule, and a duo-binary job also against the parity rule on S, before the job reaches the encoder. The encoder keeps its own intake test of the mod-4 rule in both codes as a backstop. The coded stream follows the mother layout, so puncturing, packing and repetition are unchanged.

The encoder unit test measures back-to-back K = 8,192 blocks as in binary mode (``make -f dv/unit/enc/enc.mk enc-test``):

=============================  =======  ===  ================  =============
Jobs                           Masks    REP  Cycles per block  Gb/s, 533 MHz
=============================  =======  ===  ================  =============
duo-binary                     R = 1/3  1    257               16.99
duo-binary                     R = 8/9  1    257               16.99
binary and duo-binary in turn  R = 8/9  1    257               16.99
=============================  =======  ===  ================  =============

With binary jobs, every handshake and coded beat of the phases of the released encoder unit test (seeds 1 and 2) falls in the same cycle as on the design without the duo-binary mode. The encoder has not been synthesized with the duo-binary matrices, so the slack and area figures of the section Encoder are those of the binary-only design.

HARQ
~~~~

The header stage compares the CODE of a source header (byte 0x0A bits 3:2) with the job's CODE beside K and PSET, in both formats, and a difference fails the job with HARQ_MISMATCH before its input request, as a K mismatch does. A header written by the released design holds 0 there, so it passes the check of a binary job only. The output packer writes the job's CODE into the committing header. The invalidating header keeps CODE at 0, because its VALID is 0.
