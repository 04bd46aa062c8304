Synthesis and timing
====================

Allegheny-FEC is synthesized and timed with the stock OpenROAD flow on ASAP7, at 533 MHz (a period of 1,876 ps). Three flows cover the design. ``make synth`` takes each unit through synthesis and global placement and reads its setup slack at the slow corner. ``make pnr`` lays a unit out through detailed route and reads setup and hold slack at the slow (WC) and fast (BC) corners on the extracted parasitics. ``make synth-top`` synthesizes the shipped top and times the paths between its units. The full decoder holds 128 lanes and several million cells, which does not fit the 24 GB of one machine in a timing or layout run. The lane is therefore synthesized once, the engine is timed in parts, and the large units are laid out in parts, some of them at reduced sizes.

Constraints
-----------

Every unit run of ``make synth`` and ``make pnr`` uses the one configuration ``syn/unit/config.mk`` and the one constraint file ``syn/unit/constraint.sdc``. The configuration names the top module of each unit, its parameters, its boxes and any die size. The units are synthesized with ``ALF_RAM_MACROS`` defined, so their large RAMs are macros (see RAM macros). The constraints are:

* one clock on ``clk`` with a period of 1,876 ps;
* 20 % of the period as the maximum input and output delay on every data port;
* 120 ps as the minimum input delay and 0 as the minimum output delay;
* the same delays on ``rst_n`` as on the data inputs.

In a unit run ``rst_n`` stands for the output of the unit's release stage in the top, a flip-flop on the same clock (Microarchitecture document). It is therefore timed as a data input, and the recovery and removal checks of every asynchronously reset flip-flop are made at both corners. ``make synth`` gives the worst recovery slack after placement beside the worst setup slack, and ``make pnr`` gives the worst recovery and removal slack at both corners beside setup and hold. A unit without a reset port is reported as ``no_reset``, and a unit with one but no recovery or removal figure fails. The top's constraints (``syn/top/constraint.sdc``) keep one false path, from the ``rst_n`` port, because that port is asynchronous to the clock and drives only the synchronizer. ``make synth-top`` times the recovery from the synchronizer to every release stage and leaves each unit's ``rst_n`` out of the paths between units, because the tree behind it is built and timed in the unit's own runs.

The minimum input delay stands for a neighbouring unit on the same clock tree, whose earliest output carries the tree's insertion delay and a clock-to-q. With a minimum of 0 against the ideal port clock, hold repair pads every input once the tree is built.

``make synth`` runs global placement without its timing-driven and routability-driven passes and skips the flow's metric reports, to keep the largest units within an hour. ``make pnr`` reads the same configuration through ``syn/pnr/config.mk``, turns both placement passes back on, builds a real clock tree and repairs hold at the fast corner with a margin of 20 ps. Some units need settings of their own in ``syn/pnr/config.mk``, set only for the units in the table.

.. list-table::
   :header-rows: 1
   :widths: 22 33 45

   * - Setting
     - Units
     - Effect and reason
   * - ``port_ref`` 1
     - ``axi``, ``host``, ``metric_stack``, ``rate_rec_top``
     - Port delays count from the clock's arrival at one of the unit's registers (``-reference_pin``), and an input's minimum is 20 ps. A pin-sized die, spread-out macros or box registers right behind the ports give these units clock trees far deeper than 120 ps, and in a chip they hang on the same balanced tree as their neighbours.
   * - ``port_ref`` 2
     - ``sched_top``, ``ext_mem_top``, ``harq_top``, ``harq_rd``, ``harq_wr``, ``boundary_bank`` and the four reduced parts
     - As above, but once the tree is built the reference is the flip-flop at the median of the clock arrivals (``syn/pnr/repair_hook.tcl``). The first register that the constraints find can be a macro or sit at either end of the tree.
   * - ``hold_buf`` 50
     - the units of ``port_ref`` 2
     - Hold repair may add buffers up to 50 % of the instances, because the flow's default limit stopped it with hold unmet.
   * - Utilization
     - 30 % for ``agen``, ``sched_check``, ``ext_mem_top``, ``harq_rd`` and ``harq_wr``, 25 % for both bank networks
     - Room for detailed route and for the hold buffers at the macros.
   * - Placement density 0.30
     - both bank networks
     - Global placement spreads the cells over the whole core. At the default of 0.55 the read network's cells sat at about 50 % in the middle of a 20 % die, and its global routes filled M2 and M3 there.
   * - Pin spacing of two tracks
     - both bank networks
     - Every data input reaches every port, so the pin placer packs the 3,118 pins of a network onto every track in the middle of each edge.
   * - Die size
     - ``host`` 160 um (also in ``make synth``), ``boundary_bank`` 170 um
     - Room for the host registers' cells, and for the 12,304 pins of a boundary bank.
   * - ``macro_gap`` 10 um
     - ``chan_buf``, ``ext_mem_top``, ``harq_rd``, ``harq_wr``, ``loader_l8``
     - Rows between the macros, so that detailed placement can legalize the buffers placed near them.

``make synth-top`` has its own configuration and constraints in ``syn/top``, with the same clock, 20 % as the maximum and 0 as the minimum delay on every data port, and false paths from ``rst_n`` and through the ``rst_n`` pin of every unit.

RAM macros
----------

The RAM wrappers ``alf_ram_sp`` and ``alf_ram_1r1w`` keep their behavioral arrays as the simulation view. When ``ALF_RAM_MACROS`` is defined, an array of more than 4,096 bits, or any array whose instance sets ``FORCE_MACRO``, is built from ASAP7 macros instead. The macro is picked by depth and tiled across the width, and unused bits are left open. A one-read one-write array deeper than 128 words is split into banks of 128 words, and the bank of a read is registered to select its data. The write mask of the register files is tied high.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Depth
     - Macro
   * - ``alf_ram_sp``
     - up to 64
     - ``fakeram7_64x256``
   * - ``alf_ram_sp``
     - 65 to 128
     - ``fakeram7_128x64``
   * - ``alf_ram_sp``
     - 129 to 256
     - ``fakeram7_256x32``
   * - ``alf_ram_sp``
     - 257 to 2,048
     - ``fakeram7_2048x39``
   * - ``alf_ram_1r1w``
     - up to 32
     - ``fakeregfile_32x46``
   * - ``alf_ram_1r1w``
     - 33 to 64
     - ``fakeregfile_64x64``
   * - ``alf_ram_1r1w``
     - 65 and more
     - ``fakeregfile_128x64``, in banks of 128 words

The arrays below 4,096 bits that are forced onto macros are the row copies of the classes in the hard-decision store. Two RAMs of the scheduler lie just above the threshold and map onto register files without being forced: the descriptor store (16 words of 260 bits, six ``fakeregfile_32x46``) and the reorder entries (64 words of 65 bits, two ``fakeregfile_64x64``). The scheduler's snapshots and results stay flip-flop arrays, because register files there cost setup slack in the dispatch path (Known issues document, section Weaknesses found).

A macro's read data is defined only in the cycle after a read, while the behavioral array holds it until the next read. A user that samples it later therefore passes the plain simulation and fails on silicon. The simulation models in ``dv/ram`` have the macros' own module and port names and follow their Liberty files:

* a read or a write takes effect at the rising clock edge, and there is no write mask (a register file with a mask bit low is flagged);
* the read data in every cycle that does not follow a read, including the cycle after a write of a single-port macro, is a fresh random word;
* a register-file read of the word that is written in the same cycle returns a random word, because the Liberty file gives it no result.

Verilator has no unknown value, so the random word stands in for it and turns a late sample into wrong bits, which the bit-exact checks catch. Every test of a RAM user that has a macro in its build has a macro variant that defines ``ALF_RAM_MACROS`` and adds the models (file list ``dv/ram/ram.f``), and ``make test`` runs them all, except rate recovery's. Its job RAM (16 words of 484 bits) maps onto register files, and its unit test has no macro variant (Known issues document), so the quick top-level tests on the macro models are the only runs of that RAM on them.

.. list-table::
   :header-rows: 1

   * - Macro variant
     - RAM users with a macro in the build
   * - ``make -f dv/unit/sched/sched.mk sched-test-macro``
     - descriptor store and reorder entries
   * - ``make -f dv/unit/engine/engine.mk engine-test-macro`` (4 lanes)
     - channel buffers, extrinsic and reuse memories, metric stacks, hard-decision row copies
   * - ``make -f dv/unit/loader/loader.mk loader-test-macro``
     - channel loader banks
   * - ``make -f dv/unit/harq/harq.mk harq-test-macro``
     - HARQ source and sum buffers
   * - ``make -f dv/unit/enc/enc.mk enc-test-macro``
     - encoder natural buffers
   * - ``make -f dv/tb/tb.mk tb-test-macro``
     - every RAM of the reduced configuration

Engine parts
------------

Without its 32 lanes the engine is about 570,000 cells by the sum of its parts, too large to place within an hour, so it is timed in parts. Each submodule of more than about 2,000 cells is a unit of its own, and the unit ``engine_top`` is the engine with every one of those submodules replaced by a box. The bank networks of the extrinsic memory and the CRC unit of the output stage stay inside their units and also run alone.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Unit
     - Top module
     - Contents
   * - ``engine_top``
     - ``alf_engine``
     - The engine's own logic: the branch inputs of every lane, the masks of idle lanes, the address pipeline to the write-back and the selection of the active address generator, with all the submodules below as boxes
   * - ``lane``
     - ``alf_siso_lane``
     - One of the 32 SISO lanes
   * - ``engine_ctrl``
     - ``alf_engine_ctrl``
     - The engine controller
   * - ``chan_buf``
     - ``alf_chan_buf``
     - The two channel buffers (20 ``fakeram7_64x256``) and the rotation of their rows onto the lanes
   * - ``ext_mem``
     - ``alf_ext_mem``
     - The four extrinsic class memories, the a-priori reuse memory and the read and write bank networks
   * - ``metric_stack``
     - ``alf_metric_stack``
     - One metric stack. The forward and backward stacks are the same module with the same parameters, so one run times both.
   * - ``agen``
     - ``alf_ilv_agen``
     - One of the two interleaver address generators
   * - ``hd_store``
     - ``alf_hd_store``
     - The hard-decision store with its bank network and its 128-bit CRC unit
   * - ``boundary``
     - ``alf_boundary``
     - The boundary store with its two constituent banks
   * - ``engine_out``
     - ``alf_engine_out``
     - The result queue, the reader of the hard-decision store and the output CRC unit

A box (``syn/unit/*_box.sv``) has the ports of the module that it replaces, registers every input and drives every output from a register, so each side of a box boundary is timed between registers. The boxes of the lane and the two stores fold the input registers onto the outputs with an XOR. The other boxes share one core (``syn/unit/alf_box_core.sv``), which also feeds each output register from its neighbour. Where a box has more output bits than input bits, this keeps every output register distinct and not constant, because synthesis would otherwise merge or remove the logic that it drives.

A path that crosses a box is timed in two parts. The submodule's own run times its side against the 20 % input or output delay, and the top part times the rest from or to the box registers. All lane outputs are registered in the lane, so paths from a lane into the engine are timed exactly. Paths into a lane end at the box registers and leave out the lane's own input logic, which the lane run times against its input delay.

Layout parts of the large units
-------------------------------

The scheduler, rate recovery, the encoder, the HARQ combiner, the host registers and the engine's extrinsic memory, boundary store and hard-decision store are laid out in parts, from the same configuration and constraints, because a layout run must finish within a few hours and its detailed route within the machine's memory. Each large submodule is a part of its own, and the top part is the unit with those submodules as boxes (``boxed``, ``box`` and ``keep`` in ``syn/unit/config.mk``), as for the engine. The cells come from the flow's synthesis step of each part alone.

.. list-table::
   :header-rows: 1

   * - Unit
     - Part
     - Module
     - Cells
     - Routed clean
   * - Scheduler
     - ``sched_top``
     - ``alf_sched``, four boxes
     - 29,051
     - release 1.2
   * -
     - ``sched_fetch``
     - ``alf_sched_fetch``
     - 22,669
     - yes
   * -
     - ``sched_check``
     - ``alf_sched_check``
     - 30,615
     - yes
   * -
     - ``sched_cpl``
     - ``alf_sched_cpl``
     - 21,729
     - yes
   * -
     - ``sched_hazard``
     - ``alf_sched_hazard``
     - 16,079
     - yes
   * - Rate recovery
     - ``rate_rec_top``
     - ``alf_rate_rec``, three boxes
     - 48,600
     - yes
   * -
     - ``rr_match``, ``rr_rep``
     - ``alf_stream_match``, ``alf_rr_rep``
     - see Results
     - yes
   * -
     - ``rr_depunct_top``
     - ``alf_rr_depunct``, scale slices, expansion and alignment as boxes
     - 24,941
     - no
   * -
     - ``rr_expand``
     - ``alf_rr_expand``
     - 25,417
     - no
   * -
     - ``rr_align``
     - ``alf_rr_align``
     - 28,877
     - no
   * -
     - ``rr_scale``
     - ``alf_rr_scale`` (one of eight alike slices)
     - 5,096
     - release 1.2
   * - Encoder
     - ``enc_top``
     - ``alf_encoder``, four boxes
     - 31,127
     - yes
   * -
     - ``enc_buf``
     - ``alf_enc_buf`` (one of three alike buffers)
     - 45,433
     - release 1.2
   * -
     - ``enc_pass2``
     - ``alf_enc_pass2``
     - 40,351
     - release 1.2
   * -
     - ``enc_match``, ``enc_repeat``
     - ``alf_enc_match``, ``alf_enc_repeat``
     - see Results
     - yes
   * - HARQ combiner
     - ``harq_top``
     - ``alf_harq``, five boxes
     - 31,909
     - no
   * -
     - ``harq_comb``
     - ``alf_harq_comb``
     - 22,399
     - yes
   * -
     - ``harq_hdr``
     - ``alf_harq_hdr``
     - 16,556
     - yes
   * -
     - ``harq_quant``
     - ``alf_harq_quant``
     - 10,266
     - yes
   * -
     - ``harq_rd``
     - ``alf_harq_rd``
     - 9,406
     - yes
   * -
     - ``harq_wr``
     - ``alf_harq_wr``
     - 7,503
     - yes
   * - Extrinsic memory
     - ``ext_mem_top``
     - ``alf_ext_mem``, both bank networks as boxes
     - 15,297
     - no
   * -
     - ``bank_net_read``, ``bank_net_write``
     - ``alf_bank_net``
     - see Results
     - no
   * - Boundary store
     - ``boundary_top``
     - ``alf_boundary``, two bank boxes
     - 57,404
     - no
   * -
     - ``boundary_bank``
     - ``alf_boundary_bank`` (one of two alike banks)
     - 34,628
     - no
   * - Host registers
     - ``host_top``
     - ``alf_host_regs``, the 16 parameter sets and the statistics as boxes
     - 28,114
     - yes
   * -
     - ``host_pset``
     - ``alf_host_pset`` (one of 16 alike parameter sets)
     - 3,137
     - yes
   * -
     - ``stats``
     - ``alf_stats``
     - see Results
     - yes
   * - Hard-decision store
     - ``hd_store_top``
     - ``alf_hd_store``, CRC unit as a box
     - 100,506
     - no
   * -
     - ``crc``
     - ``alf_crc_par``
     - see Results
     - yes

The rate recovery matcher is laid out with a one-bit payload in place of the seven bits that rate recovery carries, so its item and report outputs carry the output delay instead of entering the depuncturing pipeline. A part must stay well below 70,000 cells, because the detailed route of a part of 30,000 to 50,000 cells takes 9 to 20 GB. The depuncturing pipeline is therefore divided along its stages (Microarchitecture document, section Repetition combiner, scale and depuncturing), and its expansion network (``rr_expand``) and group alignment (``rr_align``) are parts of their own. In the last column, yes means routed clean on the present design, and release 1.2 means routed clean on that release and not since. The Known issues document lists every part without a clean route on the present design.

Reduced sizes
~~~~~~~~~~~~~

Four parts are laid out at reduced sizes: the channel loader, which has no large submodule because synthesis folds its address maps into it, the engine top, and the top parts of the hard-decision store and the boundary store, which are mostly their own logic. Past 40,000 cells the requirements let a block be laid out at a reduced size. Each reduced part keeps its RTL and its boxes and takes a smaller configuration from ``syn/unit/alf_layout_pkg.sv`` as its top parameter ``CFG``. Fewer lanes narrow the rotations, selects and box ports of a part, and every pipeline stage, state machine and per-lane register stays. The hard-decision store's top part keeps its 32 lanes and takes a largest K of 2,048 instead, because its array of 16,384 bits and its column selects grow with K and not with the lanes. The loader at 8 lanes also takes a largest K of 2,048, which keeps its staging banks at 128 rows on the ``fakeram7_128x64`` macros of the full loader. Both columns of cells come from the flow's synthesis step on the present design.

.. list-table::
   :header-rows: 1

   * - Reduced part
     - Full part
     - Configuration
     - Cells of the full part
     - Cells reduced
   * - ``loader_l8``
     - ``loader``
     - 8 lanes, largest K 2,048
     - 110,898
     - 40,862
   * - ``engine_top_l8``
     - ``engine_top``
     - 8 lanes, largest K 8,192
     - 95,972
     - 30,714
   * - ``hd_store_top_k2048``
     - ``hd_store_top``
     - 32 lanes, largest K 2,048
     - 100,506
     - 41,736
   * - ``boundary_top_l16``
     - ``boundary_top``
     - 16 lanes, largest K 8,192
     - 57,404
     - 28,725

The engine at 8 lanes decodes like the shipped one. Its unit test (``make -f dv/unit/engine/engine.mk engine-test-8``, outside ``make test``) matches the model on every bit, with both stores at 8 lanes. The loader at 8 lanes, the boundary store at 16 lanes and the hard-decision store at a largest K of 2,048 are not simulated at these sizes.

Register copies
---------------

Several units keep copies of a register whose fanout synthesis would otherwise build as a chain of buffers of 1 to 2 ns. Each copy drives one slice of the fanout, is asserted equal to its original and sits in an instance of its own, because synthesis merges equal flip-flops within one module. Kept instances carry the ``keep_hierarchy`` attribute. No copy changes an output bit or a latency.

.. list-table::
   :header-rows: 1
   :widths: 25 50 25

   * - Unit
     - Copies
     - Assertion
   * - Channel loader
     - The select of the job multiplexer (``u_job_sel``, ``alf_loader_sel_copy``) beside ``copy_sel``, and one read pointer of the output queue per lane, each with its own toggle loop
     - ``a_job_sel_copy``, ``a_lane_read_copies``
   * - Metric stack
     - The top-row and next-row compares in 12 copies, one per 256-bit slice of ``bypass_q`` and ``next_reg`` (``alf_stack_sel_copy``)
     - ``a_select_copies``
   * - HARQ combiner
     - The combine flag and the one-hot beat register in eight copies, one per eight sums. The input slice is 18 parts (``alf_harq_slice_part``), each a two-entry FIFO that writes an entry only when the input is valid and its own count shows room, so the combiner's ready moves only their pointers and counts.
     - ``a_combine_copies``, ``a_beat_copy``, ``a_parts_step``, ``a_parts_handshake``
   * - Rate recovery
     - The LLR scale in each of the eight scale slices, loaded with the stage-1 register ``it1``
     - asserted equal to ``it1``

The hard-decision store registers its column selects (``col_sel``) and row write enables (``row_we``) one cycle ahead of their use instead, checked by ``a_col_sel_cursor`` and ``a_row_we_class``.

Running the flows
-----------------

Every flow target needs ``FLOW_HOME`` set to the stock flow. None of them is part of ``make ci``.

``make synth`` runs every unit, largest first, two flow runs at a time with three cores each (``SYNTH_JOBS`` and ``NUM_CORES`` change this). ``make synth SYNTH_UNITS="lane crc128"`` runs the units named, which can be any unit or part of ``syn/unit/config.mk``. Each unit builds in ``build/synth/<unit>``, which is emptied before the run as in ``make pnr``, and its timing summary, with the ten worst endpoints and the three worst paths in full, is written to ``reports/asap7/alf_<unit>/base/alf_timing.rpt`` there. The target prints one line per unit with its cells, worst setup slack and worst recovery slack, and fails if a unit does not finish, misses a figure or has negative slack.

``make synth-top`` synthesizes the shipped top (``alf_top``) with the four engines replaced by register boxes (``syn/top/alf_engine_box.sv``), because four full engines would be at least 2.6 million cells and about three hours of synthesis. Every other unit is synthesized in full, and each unit of more than 2,000 cells is kept as its own netlist, so that it keeps its ports. OpenSTA then times the netlist at the slow corner without placement or wire load. For each unit it takes the 200 worst endpoints of the paths through its input pins and through its output pins, and a path counts as a path between units when it starts in one unit and ends in another. Paths from and to the ports of the top are left out, because the unit runs time them. The report is ``build/synth/top/reports/asap7/alf_top/base/alf_top_timing.rpt``, with the worst path of every pair of units. The target fails if synthesis or timing does not finish or a path between units has negative slack. A path into an engine box ends at its input registers, so the engine logic next to its ports is timed only by the engine's parts.

``make pnr`` takes each unit in ``PNR_UNITS`` through the stock flow to detailed route and the final report. By default that is every unit and layout part of the design, the largest first, so one plain ``make pnr`` lays out the whole decoder unit by unit. Up to three units run at once (``PNR_JOBS``), each with a third of the cores (``NUM_CORES`` sets the cores of each run), and a unit starts only when its expected peak, from ``syn/pnr/memory.tsv``, fits beside those of the running units within the machine's memory less 2 GB (``PNR_MEMORY_GB`` sets the budget). A unit that the file does not list counts as 6 GB. A part of 30,000 to 50,000 cells takes 9 to 20 GB at its peak, so a machine of 24 GB runs one such route beside small units. Each unit builds in ``build/pnr/<unit>``, which is emptied before the run because the flow does not rebuild a step when only the configuration has changed. With ``PNR_RESUME=1`` the folder is kept, and a stopped run goes on from its last finished step, for example a detailed route from its global route. After the final report, ``syn/pnr/report.tcl`` writes ``alf_pnr.rpt`` with slack timed on the parasitics that OpenRCX extracts from the routed layout. Once every unit has ended, ``syn/pnr/pnr.sh`` prints one line per unit with setup WNS and TNS at the slow corner, hold WNS at the fast corner, recovery and removal WNS, cells, area, utilization, route violations, run time and peak memory, and a second line with the other corner's figures. The target fails on a missing figure, on negative setup, hold, recovery or removal slack at either corner and on any route violation. Cells and area leave out filler and tap cells and include the tie cells, clock buffers and hold buffers that the flow adds.

``make lane-lec``, ``make lane-gate`` and ``make lane-gate-xstart`` check the lane's netlists after ``make pnr PNR_UNITS=lane``. ``lane-lec`` proves the synthesized netlist equivalent to the RTL, ``lane-gate`` runs the lane unit test on a netlist in Verilator, and ``lane-gate-xstart`` starts it from unknown state in Icarus. They take the routed netlist (``6_final.v``) when detailed route wrote it after the last synthesis and the synthesized one (``1_2_yosys.v``) otherwise, and ``LANE_NETLIST`` and ``LANE_SYNTH_NETLIST`` name other netlists. ``make lane-xstart`` starts the lane RTL from unknown state and is part of ``make test``.

``make top-gate`` runs the top-level test ``gate`` on a flat netlist of the reduced top (``alf_top_small``, one engine of four lanes, largest K 8,192), and ``make top-gate-xstart`` starts that netlist from unknown state in Icarus. They make the netlist with Yosys alone, outside the stock flow. ``syn/gate/gate.ys`` reads the RTL with the slang frontend and ``ALF_RAM_MACROS`` defined, synthesizes it flat, maps the flip-flops with ``dfflibmap`` and the logic with ABC onto the slow-corner RVT cells, and keeps the RAM macros as boxes, which the simulations take from the macro models. ABC runs its ``&nf`` mapper alone (``syn/gate/map.abc``), because its default script did not finish within 53 minutes on this netlist. For Verilator, ``make top-gate`` has Yosys flatten the netlist once more onto the cell functions of the Liberty files, because Verilator could not inline that many cell instances in the memory and time available. Icarus needs close to 10 GB to compile the netlist.

The Test plan document, sections Gate-level checks of the lane and Gate-level checks of the top, says what each check does. ``make synth-lane`` and ``make synth-bank-net`` take one lane or one rotation network through the flow with their own configurations in ``syn/lane`` and ``syn/bank_net``.

Results
-------

Every figure in this section was measured on the present design, except where a row or sentence names another design.

Timing after placement
~~~~~~~~~~~~~~~~~~~~~~

The table gives the cells after synthesis, with each RAM macro counted as one cell, and the worst setup and recovery slack at the slow corner after global placement and placement repair (``3_4_place_resized``). Plain ``make synth`` gives every row but those of the checker part, the two stream matchers and the HARQ header stage, which ``make synth SYNTH_UNITS="sched_check rr_match enc_match harq_hdr"`` gives, and every row is reproduced with ``make synth SYNTH_UNITS=<unit>``. The engine top and the metric stack have no recovery check, because their reset port drives no cell (``reset_unused``). Plain ``make synth`` took 101 minutes on eight cores beside other runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Top module
     - ``SYNTH_UNITS``
     - Cells
     - Worst setup slack (ps)
     - Worst recovery slack (ps)
   * - Scheduler
     - ``alf_sched``
     - ``sched``
     - 100,668
     - +191.9
     - +170.4
   * - Checker part of the scheduler
     - ``alf_sched_check``
     - ``sched_check``
     - 30,615
     - +497.5
     - +1,266.6
   * - AXI master
     - ``alf_axi_master``
     - ``axi``
     - 26,162
     - +276.7
     - +1,107.0
   * - Host registers
     - ``alf_host_regs``
     - ``host``
     - 70,768
     - +220.7
     - +53.6
   * - Statistics
     - ``alf_stats``
     - ``stats``
     - 14,603
     - +172.6
     - +839.6
   * - Rate recovery
     - ``alf_rate_rec``
     - ``rate_rec``
     - 182,100
     - +218.2
     - +443.4
   * - Stream matcher with the parameters of rate recovery
     - ``alf_stream_match``
     - ``rr_match``
     - 14,681
     - +111.5
     - +1,289.4
   * - Bit-stream matcher of the encoder
     - ``alf_enc_match``
     - ``enc_match``
     - 4,507
     - +320.0
     - +1,296.3
   * - Channel loader
     - ``alf_chan_loader``
     - ``loader``
     - 110,898
     - +191.3
     - +1,169.5
   * - Engine top, submodules as boxes
     - ``alf_engine``
     - ``engine_top``
     - 95,972 with the boxes
     - +380.5
     - no reset in use
   * - Engine controller
     - ``alf_engine_ctrl``
     - ``engine_ctrl``
     - 8,124
     - +550.1
     - +1,089.2
   * - Channel buffers
     - ``alf_chan_buf``
     - ``chan_buf``
     - 46,211
     - +348.3
     - +1,489.9
   * - Extrinsic memory with its bank networks
     - ``alf_ext_mem``
     - ``ext_mem``
     - 88,658
     - +37.4
     - +1,468.0
   * - Metric stack
     - ``alf_metric_stack``
     - ``metric_stack``
     - 38,664
     - +163.9
     - no reset in use
   * - Engine output stage with its CRC unit
     - ``alf_engine_out``
     - ``engine_out``
     - 22,942
     - +462.0
     - +1,355.6
   * - Interleaver address generator
     - ``alf_ilv_agen``
     - ``agen``
     - 9,276
     - +382.8
     - +1,278.0
   * - Bank network, read
     - ``alf_bank_net``
     - ``bank_net_read``
     - 41,670
     - +284.9
     - +1,497.6
   * - Bank network, write
     - ``alf_bank_net``
     - ``bank_net_write``
     - 40,371
     - +283.8
     - +1,489.7
   * - SISO lane (radix-8)
     - ``alf_siso_lane``
     - ``lane``
     - 99,365
     - +195.7
     - +1,282.8
   * - CRC, 64-bit beats
     - ``alf_crc_par``
     - ``crc``
     - 10,404
     - +925.3
     - +1,331.1
   * - CRC, 128-bit beats
     - ``alf_crc_par``, DATA_W = 128
     - ``crc128``
     - 18,722
     - +744.4
     - +1,328.3
   * - Output packer
     - ``alf_out_packer``
     - ``packer``
     - 10,807
     - +366.9
     - +1,363.1
   * - Encoder
     - ``alf_encoder``
     - ``enc``
     - 204,421
     - +128.9
     - +588.3
   * - HARQ combiner
     - ``alf_harq``
     - ``harq``
     - 82,531
     - +241.3
     - +780.2
   * - Header stage of the HARQ combiner
     - ``alf_harq_hdr``
     - ``harq_hdr``
     - 16,556
     - +589.7
     - +1,376.9
   * - Hard-decision store with its 128-bit reader and CRC unit
     - ``alf_hd_store``
     - ``hd_store``
     - 118,626
     - +247.0
     - +756.1
   * - Boundary store
     - ``alf_boundary``
     - ``boundary``
     - 91,011
     - +331.5
     - +1,407.0

The stream matcher runs alone with the parameters of rate recovery (16 entries, 512-bit beats of 64 LLRs, 17-bit lengths) and a one-bit payload, and the encoder's matcher with its three entries. The table below gives the worst path of the runs above. The ten worst paths of every unit are in the summary of its timing report.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Unit
     - Worst path
     - Levels
   * - Extrinsic memory
     - The window count ``windows`` through the read network's rotation into its output register
     - 15
   * - Metric stack
     - ``blk_quads`` through one copy of the top-row compare to ``bypass_q``
     - 18
   * - Encoder
     - The job input through the matcher's request numbering to ``alloc_number``
     - 22
   * - Stream matcher with the parameters of rate recovery
     - Head pointer to the item status
     - 22
   * - Statistics
     - The read address ``read_word`` through the counter select to ``read_data``
     - 12
   * - Channel loader
     - The copy select ``copy_sel`` to the write port of a staging-bank macro
     - 19
   * - Scheduler
     - The fetch part's head slot to the engine table's ``assigned``
     - 22
   * - SISO lane
     - Forward recursion loop, with about 700 ps of buffers on one metric register bit (Microarchitecture document, section Decoder engine, SISO lane)
     - 19
   * - Rate recovery
     - The matcher's head pointer to the read address of the job RAM's macros
     - 23
   * - Host registers
     - The read address ``ar_word`` through the register select to ``s_axil_rdata``
     - 18
   * - HARQ combiner
     - The write port's response ready to the source buffer's macros in the read port
     - 23
   * - Hard-decision store
     - One column select register through its fanout and the AND-OR over the array to ``head_col_q``
     - 24
   * - AXI master
     - Read pointer of the W order queue through the client select to ``wr_dat_ready``
     - 14
   * - Checker part of the scheduler
     - Set snapshot (``snap``) through the rate and limit rules to the set check result (``set_bad``)
     - 24
   * - Bit-stream matcher of the encoder
     - Head pointer to the buffer write row
     - 18

Layout
~~~~~~

These units and parts are routed clean with the constraints of section Constraints, in which each unit's ``rst_n`` is a data input, so recovery and removal are timed at both corners beside setup and hold. Each has no route violation, a setup TNS of 0 at the slow corner and no negative slack of any kind at either corner. They were laid out on the present design, except three. The scale slice of rate recovery, which has no reset, was laid out on release 1.2, and its own file has not changed since. Rate recovery's top part and repetition combiner were laid out before the depuncturing pipeline was divided into modules, which added one constant to their package and changed nothing else that they hold. ``make pnr`` also counts the unrouted nets of the final layout. That count was read on the 128-bit CRC and the two host parts, with none left, and the other rows were routed before it was read, with no route violation. Units and parts that are not in this table have no clean route on the present design, and the Known issues document gives the best run of each.

.. list-table::
   :header-rows: 1

   * - Unit
     - ``PNR_UNITS``
     - Cells
     - Area (um\ :sup:`2`)
     - Utilization
     - Setup WNS, WC (ps)
     - Setup WNS, BC (ps)
     - Hold WNS, BC (ps)
     - Hold WNS, WC (ps)
     - Recovery WNS, WC (ps)
     - Recovery WNS, BC (ps)
     - Removal WNS, BC (ps)
     - Removal WNS, WC (ps)
   * - Coded-stream repeater of the encoder
     - ``enc_repeat``
     - 1,209
     - 108.6
     - 50.0 %
     - +535.0
     - +843.0
     - +85.7
     - +116.4
     - +1,560.6
     - +1,530.8
     - +80.0
     - +47.5
   * - Bit-stream matcher of the encoder
     - ``enc_match``
     - 4,730
     - 646.3
     - 42.0 %
     - +185.9
     - +908.3
     - +37.9
     - +34.6
     - +1,374.3
     - +1,449.7
     - +77.8
     - +41.1
   * - Top part of the encoder, four boxes
     - ``enc_top``
     - 33,839
     - 5,602.2
     - 43.1 %
     - +279.5
     - +1,070.9
     - +23.9
     - +54.7
     - +1,391.3
     - +1,474.0
     - +91.7
     - +119.7
   * - Stream matcher with the parameters of rate recovery
     - ``rr_match``
     - 16,300
     - 2,257.0
     - 43.9 %
     - +183.9
     - +848.7
     - +37.0
     - +55.7
     - +1,350.6
     - +1,442.7
     - +75.8
     - +66.8
   * - Repetition combiner of rate recovery
     - ``rr_rep``
     - 16,403
     - 2,119.1
     - 45.2 %
     - +821.6
     - +1,192.6
     - +47.2
     - +49.3
     - +1,518.2
     - +1,523.0
     - +77.2
     - +73.3
   * - Scale slice of rate recovery
     - ``rr_scale``
     - 5,044
     - 599.5
     - 40.5 %
     - +525.5
     - +1,070.1
     - +50.2
     - +34.5
     - --
     - --
     - --
     - --
   * - Top part of rate recovery, three boxes
     - ``rate_rec_top``
     - 52,117
     - 9,778.9
     - 42.5 %
     - +383.2
     - +993.0
     - +3.5
     - +22.0
     - +1,250.6
     - +1,384.3
     - +26.0
     - +37.1
   * - Quantizer of the HARQ combiner
     - ``harq_quant``
     - 11,531
     - 1,328.7
     - 44.1 %
     - +407.8
     - +978.8
     - +49.4
     - +45.4
     - +1,515.7
     - +1,517.8
     - +81.6
     - +76.8
   * - Header stage of the HARQ combiner
     - ``harq_hdr``
     - 18,584
     - 2,480.8
     - 43.7 %
     - +348.5
     - +952.3
     - +44.2
     - +56.8
     - +1,507.0
     - +1,522.3
     - +66.1
     - +51.1
   * - Read port of the HARQ combiner
     - ``harq_rd``
     - 13,873
     - 6,698.3
     - 31.8 %
     - +515.1
     - +882.0
     - +4.0
     - +31.1
     - +1,119.1
     - +1,303.0
     - +42.3
     - +80.3
   * - HARQ write port
     - ``harq_wr``
     - 10,869
     - 2,533.4
     - 33.7 %
     - +393.8
     - +791.0
     - +14.6
     - +36.5
     - +1,169.3
     - +1,339.0
     - +26.0
     - +38.6
   * - Combining stage of the HARQ combiner
     - ``harq_comb``
     - 26,113
     - 3,166.1
     - 45.1 %
     - +202.3
     - +706.7
     - +19.5
     - +25.8
     - +1,218.4
     - +1,356.3
     - +31.4
     - +36.5
   * - Fetch part of the scheduler
     - ``sched_fetch``
     - 33,320
     - 4,591.5
     - 48.5 %
     - +373.9
     - +727.3
     - +3.7
     - +59.0
     - +1,021.0
     - +1,272.4
     - +87.4
     - +102.6
   * - Checker part of the scheduler
     - ``sched_check``
     - 36,248
     - 3,975.7
     - 34.3 %
     - +313.4
     - +964.9
     - +36.8
     - +53.9
     - +1,228.8
     - +1,389.7
     - +67.4
     - +51.6
   * - Completion part of the scheduler
     - ``sched_cpl``
     - 25,209
     - 3,868.9
     - 43.9 %
     - +211.2
     - +1,055.1
     - +37.1
     - +52.8
     - +879.3
     - +1,224.1
     - +124.5
     - +174.2
   * - Hazard part of the scheduler
     - ``sched_hazard``
     - 17,732
     - 2,342.6
     - 42.4 %
     - +716.0
     - +1,171.9
     - +37.2
     - +45.7
     - +1,108.5
     - +1,330.7
     - +66.8
     - +43.2
   * - Interleaver address generator
     - ``agen``
     - 9,442
     - 1,133.5
     - 30.6 %
     - +428.1
     - +1,026.9
     - +37.6
     - +42.7
     - +1,243.8
     - +1,381.5
     - +70.9
     - +40.8
   * - Engine controller
     - ``engine_ctrl``
     - 12,106
     - 1,548.3
     - 50.4 %
     - +451.5
     - +961.3
     - +24.2
     - +39.4
     - +1,049.4
     - +1,271.1
     - +65.1
     - +49.1
   * - CRC
     - ``crc``
     - 10,247
     - 1,571.4
     - 41.0 %
     - +874.8
     - +1,214.0
     - +39.8
     - +46.8
     - +1,481.4
     - +1,511.8
     - +68.4
     - +46.8
   * - CRC, 128-bit beats
     - ``crc128``
     - 18,454
     - 2,865.6
     - 41.0 %
     - +846.7
     - +1,191.7
     - +36.6
     - +63.5
     - +1,424.6
     - +1,473.7
     - +90.7
     - +99.7
   * - Top part of the host registers, parameter sets and statistics as boxes
     - ``host_top``
     - 30,841
     - 5,500.6
     - 43.1 %
     - +817.5
     - +1,245.7
     - +28.1
     - +78.6
     - +1,041.5
     - +1,300.2
     - +90.0
     - +116.1
   * - Parameter set of the host registers
     - ``host_pset``
     - 3,873
     - 449.9
     - 44.9 %
     - +556.9
     - +866.9
     - +47.0
     - +59.1
     - +1,352.8
     - +1,422.3
     - +74.0
     - +39.0
   * - Output packer
     - ``packer``
     - 11,889
     - 1,757.3
     - 43.6 %
     - +651.4
     - +936.5
     - +39.1
     - +45.4
     - +1,483.8
     - +1,512.8
     - +59.6
     - +42.6
   * - Statistics
     - ``stats``
     - 16,778
     - 2,250.6
     - 43.2 %
     - +331.5
     - +703.4
     - +31.4
     - +56.4
     - +1,095.9
     - +1,316.4
     - +72.5
     - +61.1
   * - AXI master
     - ``axi``
     - 31,668
     - 3,920.7
     - 42.8 %
     - +344.2
     - +1,008.7
     - +14.6
     - +24.0
     - +938.2
     - +1,232.9
     - +24.9
     - +38.7

Timing between units
~~~~~~~~~~~~~~~~~~~~

``make synth-top`` on the present design gives 834,933 cells and 143,120.9 um\ :sup:`2` for the top without the engines' contents. Every path between two units has positive slack, the worst +379.2 ps, and the reset release from the synchronizer to each of the 15 unit stages has +1,740.6 ps of recovery slack, without wire delay because the netlist is not placed. The reset tree inside each unit is timed by the unit's own runs, so the unit resets are left out of the pairs. Synthesis took 39 minutes and timing 23 minutes with two cores for the run, while other runs shared the machine. The table gives the worst path of each pair of units.

.. list-table::
   :header-rows: 1
   :widths: 40 15 10

   * - Worst path of a pair of units
     - Slack (ps)
     - Levels
   * - Rate recovery (matcher head pointer) to the drop counter of the statistics
     - +379.2
     - 24
   * - HARQ combiner (read pointer of the header stage's job queue) to the request number of rate recovery's matcher
     - +418.3
     - 24
   * - Encoder (matcher beat register) to the drop counter of the statistics
     - +440.5
     - 23
   * - Rate recovery (matcher free pointer) to the HARQ combiner's report
     - +522.5
     - 30
   * - Rate recovery (matcher free pointer) to the encoder's completion marks
     - +547.8
     - 29
   * - Rate recovery (matcher free pointer) to the engine release of the scheduler's report port
     - +632.6
     - 26
   * - Every other pair
     - +660.3 or more
     -

The drop event of each stream matcher reaches the 64-bit drop counter in the host registers without a register, which makes it the worst pair. Three unit outputs follow their inputs combinationally: the output packer's ``res_ready`` and ``store_ready`` follow its result and store outcome inputs, and the scheduler's ``rep_ready`` follows every ``rep_valid`` through the round-robin grant of its report port. Every input that these outputs drive ends at flip-flops in the unit that receives it, so no combinational path crosses two unit boundaries, in the reduced and in the shipped configuration.

Gate-level checks
~~~~~~~~~~~~~~~~~

The radix-8 lane has no layout netlist (Known issues document), so its checks run on the synthesized netlist of ``make synth SYNTH_UNITS=lane``, given as ``LANE_NETLIST`` and ``LANE_SYNTH_NETLIST``. On the present RTL, ``make lane-xstart`` passes 16,277 checks (Microarchitecture document, section Decoder engine, SISO lane).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Result on the synthesized netlist of the present lane
   * - ``make lane-lec``
     - Passed, by register correspondence and ``dprove``, with 1,277 s of proof in ABC on a miter of 12,349 register pairs
   * - ``make lane-gate``
     - Passed, 148,653 checks and none failed (54,442 binary and 51,342 duo-binary), without the path metric checks, on the netlist flattened to 313,131 gates
   * - ``make lane-gate-xstart``
     - Passed, 16,277 checks and none failed

The reduced top's three steps below ran on the present design. Each make target synthesizes the netlist in one Yosys run. Three groups of port payloads come from storage without reset (the W channel of the AXI master, the check word, queue and tag of both input request channels, and the coded stream). Each is gated with its valid, so it is zero while the valid is low (Interface document, section Reset), and ``top-gate-xstart`` checks every output port whether or not its valid is high. Run times are wall times on the eight-core machine with other runs beside them.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Step
     - Result
     - Run time
   * - Synthesis
     - 962,425 cells with a cell area of 134,716.3 um\ :sup:`2` without the macros: 150,553 flip-flops (26,354 ``DFFASRHQNx1`` with asynchronous reset or set and 124,199 ``DFFHQx4`` without), 811,731 logic cells and 141 RAM macros (57 ``fakeram7_2048x39``, 53 ``fakeregfile_128x64``, 29 ``fakeregfile_32x46`` and 2 ``fakeregfile_64x64``)
     - 16 min
   * - ``make top-gate-xstart``
     - Passed, 3,234 checks and none failed. Every output port was known in each of the 401 cycles after reset, and ID (0x414C4631), CONFIG (0x20000401), IRQ_STATUS (0), DQ_SIZE of queue 1 (2) and EPOCH (0, then 0xA5 after the write) read back as expected with an OKAY response.
     - 13 min to compile and 5 min to run after the synthesis
   * - ``make top-gate``
     - Passed, 38 checks and none failed (seed 1, 2,851 cycles), with the same ten port signatures as the test ``gate`` on the RTL
     - 6 min to flatten, 13 min to verilate, 11 min to compile and 26 s to run

Area against earlier releases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table compares one engine of release 1.2 with one of release 1.3, each part synthesized alone and read after synthesis (``make synth``). The duo-binary mode changed the lane, the address generator, the extrinsic memory with its bank networks, the engine controller and the engine's own logic. The unchanged parts count the same in both, from runs of release 1.3.

.. list-table::
   :header-rows: 1

   * - Part
     - Per engine
     - Release 1.2 (um\ :sup:`2`)
     - Release 1.3 (um\ :sup:`2`)
     - Change
   * - SISO lane
     - 32
     - 4,528
     - 5,471
     - +20.8 %
   * - Interleaver address generator
     - 2
     - 984
     - 1,119
     - +13.7 %
   * - Extrinsic memory with both bank networks
     - 1
     - 18,663
     - 31,033
     - +66.3 %
   * - Engine controller
     - 1
     - 1,153
     - 1,229
     - +6.5 %
   * - Engine top with its submodules as boxes
     - 1
     - 24,541
     - 26,047
     - +6.1 %
   * - Channel buffers, metric stacks (2), hard-decision store, boundary store and output stage
     - 1
     - 112,460
     - 112,460
     - unchanged
   * - One engine
     -
     - 303,673
     - 348,094
     - +14.6 %

The lane grows by the per-path branch metrics in front of each add-compare-select unit and the path sums of each LLR unit. The extrinsic memory grows with its elements from 8 to 12 bits, which takes its macros from 8 to 14. The engine top's figure includes the registers of its boxes, whose ports widened with the lane's and the extrinsic memory's.

On the present design the radix-8 lane is 99,365 cells and 12,529.5 um\ :sup:`2` after synthesis, against 41,931 cells and 5,471 um\ :sup:`2` for the radix-4 lane of release 1.3, 2.3 times the area. The Microarchitecture document, section Decoder engine, SISO lane, gives its parts. The hard-decision store with its 128-bit reader is 18,831.3 um\ :sup:`2` against 15,451.6 um\ :sup:`2` in release 1.3. The sum of one engine's parts from the runs of section Timing after placement, with the engine top and its box registers, is 578,282.9 um\ :sup:`2`, 66.1 % more than the 348,094 um\ :sup:`2` of release 1.3.

What was not run
----------------

* The engine as one unit, and the whole decoder as one netlist, which would be several million cells.
* Placement of the top of ``make synth-top``, so the paths between units are timed without wires or buffering.
* Paths through a submodule and its top part in one piece. Each side of a box boundary is timed against the 20 % port delay.
* Layout of the radix-8 lane and of the other units and parts that the Known issues document lists, and with it routed timing at both corners for them.
* The lane's gate-level checks on a layout netlist of the radix-8 lane. They ran on its synthesized netlist.
* Simulation of the netlists of every unit but the lane and the reduced top, and a four-state start of any other unit.
* The units ``rr_plan`` and ``rr_depunct`` of the configuration, because rate recovery places whole.
* The loader at 8 lanes, the boundary store at 16 lanes and the hard-decision store at a largest K of 2,048 in simulation.
