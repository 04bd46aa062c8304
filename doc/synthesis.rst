Synthesis and timing
====================

Every unit is synthesized and timed on its own with the stock OpenROAD flow on ASAP7, at 533 MHz (a period of 1,876 ps) and the slow corner. A unit runs through synthesis, floorplan and global placement, and its setup timing is then read with parasitics estimated from the placement. The full decoder holds 128 lanes and is several million cells, which does not fit the memory of a timing run, so the lane and the engine are each synthesized once and the engine is timed with its lanes replaced by boxes (see below).

Running it
----------

``make synth`` runs every unit, largest first, two flow runs at a time with three cores each, and prints one line per unit. ``make synth SYNTH_UNITS="lane crc"`` runs the units named. The flow is found through ``FLOW_HOME``. Each unit builds in ``build/synth/<unit>``, and its timing summary, with the ten worst endpoints and the three worst paths in full, is written to ``reports/asap7/alf_<unit>/base/alf_timing.rpt`` there. The target fails if a unit does not finish or has negative setup slack.

Every unit uses the one configuration ``syn/unit/config.mk`` and the one constraint file ``syn/unit/constraint.sdc``. The configuration names the top module, its parameters and any die size of each unit. The constraints are:

* one clock on ``clk`` with a period of 1,876 ps;
* 20 % of the period as the maximum input and output delay on every data port, and 0 as the minimum;
* a false path from ``rst_n``, because the reset tree is only built after placement.

Global placement is run without its timing-driven and routability-driven passes, and the flow's own metric reports are skipped, to keep the largest units within an hour. The floorplan step's timing repair is kept.

RAM macros
----------

The RAM wrappers ``alf_ram_sp`` and ``alf_ram_1r1w`` keep their behavioral arrays as the simulation view. When ``ALF_RAM_MACROS`` is defined, which only the synthesis configuration does, an array of more than 4,096 bits is built from ASAP7 macros instead. The macro is picked by depth and tiled across the width, and unused bits are left open.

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
     - 65 to 128
     - ``fakeregfile_128x64``

Note that the behavioral array holds its read data until the next read, while a macro's read data is only defined in the cycle after a read. The macro mapping has not been simulated, so a user that samples read data later than that cycle would differ on silicon.

Engine with lane boxes
----------------------

For the engine run, ``syn/unit/alf_siso_lane_box.sv`` takes the place of the lane. It has the lane's ports, registers every input and drives every output from a register. All lane outputs are registered in the lane itself, so paths from a lane into the engine are timed exactly. Paths into a lane end at the box registers and leave out the lane's own input logic (the branch-metric adders and the load enables), which the lane run times against its 20 % input delay. The engine's cell count below excludes the 32 boxes.

Results
-------

The table gives the cells after synthesis (with the RAM macros counted as one cell each) and the worst setup slack of each unit at the slow corner, with the step at which the slack was read. Where a unit's placement did not finish in the time available, its synthesized netlist was timed with OpenSTA without wire load, which is optimistic, and the step says so. Every row is reproduced by its make target.

.. list-table::
   :header-rows: 1

   * - Unit
     - Top module
     - Cells
     - Worst setup slack (ps)
     - Corner
     - Flow step
     - Make target
   * - Scheduler
     - ``alf_sched``
     - 109,824
     - +26
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=sched``
   * - AXI master
     - ``alf_axi_master``
     - 23,252
     - +372
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=axi``
   * - Host registers
     - ``alf_host_regs``
     - 56,054
     - +302
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=host``
   * - Statistics
     - ``alf_stats``
     - 3,671
     - +648
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=stats``
   * - Rate recovery
     - ``alf_rate_rec``
     - 211,370
     - -179
     - slow (WC)
     - synthesized netlist, no placement (OpenSTA, no wire load)
     - ``make synth SYNTH_UNITS=rate_rec``
   * - Channel loader
     - ``alf_chan_loader``
     - 94,956
     - +47.7
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=loader``
   * - Engine controller and memories, lanes as boxes
     - ``alf_engine``
     - about 445,000 (475,539 with the 32 boxes)
     - +264
     - slow (WC)
     - synthesized netlist, no placement (OpenSTA, no wire load)
     - ``make synth SYNTH_UNITS=engine``
   * - Interleaver address generator
     - ``alf_ilv_agen``
     - 6,907
     - +610
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=agen``
   * - Bank network, read
     - ``alf_bank_net``
     - 27,099
     - +383
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=bank_net_read``
   * - Bank network, write
     - ``alf_bank_net``
     - 27,812
     - +442
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=bank_net_write``
   * - SISO lane
     - ``alf_siso_lane``
     - 42,509
     - +410
     - slow (WC)
     - global placement, timing-driven (``3_3_place_gp``)
     - ``make synth SYNTH_UNITS=lane``
   * - CRC
     - ``alf_crc_par``
     - 9,258
     - +890
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=crc``
   * - Output packer
     - ``alf_out_packer``
     - 6,361
     - +888
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=packer``
   * - Encoder
     - ``alf_encoder``
     - 199,463
     - +205
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=enc``

The lane row comes from an earlier run of the same configuration with the timing-driven placement passes switched on, read after global placement. The engine's hierarchy gives the sizes of the units inside it: two address generators of 7,182 and 6,865 cells, the read and write bank networks of 27,056 and 27,086 cells, the hard-decision bank network of 4,411 cells, two CRC units of 9,283 cells, the boundary store of 107,126 cells, the hard-decision store of 130,067 cells and the two metric stacks of 38,184 and 34,081 cells around their macros.

The sizes of three units stand out. Rate recovery is 211,370 cells, the hard-decision store and the boundary store of each engine are above 100,000 cells, and the scheduler is 109,824 cells, of which 69,747 are its four one-read one-write RAMs of 4,096 bits or less, built from flip-flops. Mapping those four RAMs onto the register-file macros would remove most of that.

Lane area
---------

The lane is 42,509 cells in this run (``make synth SYNTH_UNITS=lane``). An earlier flat run of the same lane gave 37,614 cells, and the difference is optimization across the kept submodule boundaries. The table gives each submodule's share.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Flip-flops
     - Area (um\ :sup:`2`)
     - Share of cells
   * - LLR unit, forward (``u_fwd_llr``)
     - 12,096
     - 1,188
     - 1,615
     - 28 %
   * - LLR unit, backward (``u_bwd_llr``)
     - 11,928
     - 1,188
     - 1,597
     - 28 %
   * - ACS, forward (``u_fwd_acs``)
     - 5,964
     - 96
     - 707
     - 14 %
   * - ACS, backward (``u_bwd_acs``)
     - 5,806
     - 96
     - 686
     - 14 %
   * - Extrinsic stage, both (``u_fwd_ext``, ``u_bwd_ext``)
     - 2,810
     - 304
     - 382
     - 7 %
   * - Branch units and pipeline registers (lane level)
     - 3,905
     - 880
     - 618
     - 9 %
   * - Total
     - 42,509
     - 3,752
     - 5,604
     - 100 %

Each LLR unit recomputes the 16 two-step branch metrics, forms all 32 path metrics as three-input sums and reduces each group of 16 with a tree of 15 maximum operations. Its flip-flops are the path-metric stage (416), the partial maxima (208), the relative state metrics (192), the recomputed branch metrics (160) and the side data of five stages (150). The two branch units at lane level are about 320 cells each, so the lane-level registers (branch metrics, start and peer vectors, channel values and output metrics) take most of that row.

The cuts below change no output bit of the lane. They were not applied, because the lane belongs to other work in progress.

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Cut
     - Change
     - Saving per lane
   * - Factored LLR maxima
     - In ``alf_llr_r4``, register the six nonzero one-step metrics of the two steps (``lu + lp``, ``lu`` and ``lp`` per step) instead of the 16 branch metrics. In the next stage, form the 16 head sums F(s, u0) = alpha_rel(s) + one-step metric of (u0, p0) and the 16 tail sums G(m, u1) = one-step metric of (u1, p1) + beta_rel(next(m, u1)) in place of the 32 path metrics. In the stage after, take the best head into each middle state and the best tail out of it, form the eight sums per bit value (F(s, v) + best tail of next(s, v) for the first bit, best head of m + G(m, v) for the second) and reduce them in pairs. The last two stages then reduce four to one and subtract, so the latency stays five. Every maximum is the same integer as before, because the path metrics stay inside 13 bits under the relative-metric bound that the unit already asserts.
     - 2,690 cells in a plain Yosys and ABC mapping to the same library (7,752 to 6,407 cells per unit), 16 adders, 16 maximum operations and 100 flip-flops per unit. The factored unit matched the present one on 200,000 random steps with saturated and widest-spread inputs.
   * - Window start in the metric register
     - In ``alf_acs_r4``, load ``init`` into the ``metric`` register in the cycle of a valid first step (taking ``fwd_valid && fwd_first`` and ``fwd_init`` before the lane's input register) and take ``metric_in`` straight from ``metric``. Remove ``fwd_init_q`` and ``bwd_init_q`` in the lane, and drive ``fwd_metric`` and ``bwd_metric`` from the registered metric alone. The overwritten metric is never observed, because the next cycle is a valid first step, which shows the start vector.
     - 192 flip-flops and two 96-bit multiplexers; the recursion loop loses one multiplexer before the adders and gains one before the register.
   * - One-step metrics in the lane register
     - Register the six one-step metrics (60 bits) per recursion instead of the 16 branch metrics (160 bits), and form the branch sums behind the register. This adds one 10-bit adder in front of the candidate adders, outside the recursion loop.
     - 200 flip-flops, if the lane keeps its timing margin.
   * - Tournament compare in the ACS
     - Compare the four candidates of a state in two pairs and then the two winners (three comparisons) instead of all six pairs. The selected value is the same, because the candidates of a state lie within half the modulo range (asserted), so the modulo order is a total order.
     - 48 comparators, about 1,400 cells, but one more compare and select inside the recursion loop (about 250 ps at the slow corner). Only with the timing margin shown by the lane run.

Failing paths
-------------

Rate recovery has negative slack. Its fix is proposed here and left to its owner.

.. list-table::
   :header-rows: 1
   :widths: 14 30 10 8 38

   * - Unit
     - Path
     - Slack (ps)
     - Levels
     - Proposed pipelining
   * - Rate recovery
     - From ``s_tkeep[47]`` through the LLR count of the last beat, the running total, its comparison with the planned length and the beat classification, to ``ready_q`` and ``head_id`` of ``alf_rr_match``. This is read on the synthesized netlist without wire load, so the path will be longer after placement.
     - -179
     - 34
     - Take every beat through the existing holding register, and count the kept LLRs of a last beat when it is captured, so the classification starts from flip-flops. Compare the running total with the planned length in the next cycle, and derive ``ready_q`` from the holding register's occupancy, so the stream keeps one beat per cycle.

The channel loader registers each group in an input stage, registers the chunk, bank enables and bank addresses computed from it, and rotates and writes the data in the next cycle, so no path runs from its input ports to the bank write data. Its worst path after placement is on the copy side, from ``copy_sel`` through the job multiplexer to ``ld_job`` (+47.7 ps, 13 levels).

The encoder meets timing after placement without change. Its worst path (+205 ps, 24 levels) starts a block in pass 2, from the read pointer of the pass-2 queue through the three-way select of the job context and the circulation table to ``init1``. The paths that were expected to be at risk all have more margin at the same step:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Path
     - Endpoint
     - Slack (ps)
   * - Row of every bank (three-way table select, add and reduce modulo K/32)
     - ``u_pass2/u_read/read_addr``
     - +259
   * - Bank select of every step (buffer select, then 32-to-1)
     - ``u_pass2/u_read/bits``
     - +744
   * - Packing (96-bit shift by up to 127 places into the accumulator), into the output queue
     - ``u_pass2/u_out_fifo`` slots
     - +560
   * - Packing, into the accumulator
     - ``u_pass2/acc``
     - +899

Of its 199,463 cells, 135,135 (68 %) are the interleaved copies of the three input buffers. Each copy is 32 banks of 256 bits, below the 4,096-bit macro threshold, so they are built from flip-flops. The 16-entry output queue takes another 14,666 cells. The encoder's area is 28,233 um\ :sup:`2`, with its three natural-copy macros.

The other units have positive slack at the step given in the table. The scheduler is the closest, at +26 ps after placement, on the read of its descriptor RAM (from ``u_fetch`` ``head_slot`` through the 16-entry read multiplexer of the flip-flop array to ``rdata``, 26 levels). A register-file macro for that RAM, or a read address registered one cycle earlier, would give it margin. The worst paths of every unit are in the ten-path summary of its timing report.

Timing between units
--------------------

Each unit run times its own paths against a 20 % input and output delay, so no path from one unit to another is timed there. ``make synth-top`` synthesizes the shipped top (``alf_top``) once with the stock flow and times the paths between its units on the synthesized netlist with OpenSTA, at the slow corner and without wire load. The top is not placed, because the encoder alone (199,463 cells) took 43 minutes from synthesis through global placement on two cores, and the top holds several times as many cells. Its configuration ``syn/top/config.mk`` and constraint file ``syn/top/constraint.sdc`` follow the unit runs: one clock of 1,876 ps on ``clk``, 20 % of the period as the maximum and 0 as the minimum delay on every data port, and false paths from ``rst_n`` and through the ``rst_n`` pin of every unit, because the reset trees are only built after placement. The run builds in ``build/synth/top``, and its report is ``reports/asap7/alf_top/base/alf_top_timing.rpt`` there. The target fails if synthesis or the report does not finish, or if a path between units has negative slack.

Two units are replaced by register boxes. A box has the unit's ports, registers every input and drives every output from a register.

* The four engines (``syn/top/alf_engine_box.sv``), so no lane is instantiated. One engine is 475,539 cells with its lanes as boxes, so the top with four of them would be at least 2.6 million cells, by the sizes of the unit runs. At the encoder's rate of 199,463 cells in 14 minutes, that is about three hours of synthesis.
* The HARQ combiner (``syn/top/alf_harq_box.sv``). Its source buffer is a one-read one-write RAM of 256 words of 512 bits, and the RAM wrapper's macro mapping stops elaboration for any such array deeper than 128 words.

A path into a box ends at its input registers and a path out of a box starts at its output registers. The logic of a boxed unit next to its ports is timed only by the unit's own run.

Every unit of more than 2,000 cells is kept as its own netlist, which gives each one its own ports in the timed netlist. For each unit, the script takes the 200 worst endpoints of the paths through its input pins, and again through its output pins. A path counts as a path between units when it starts in one unit and ends in another, and the report lists the worst such path of every pair of units. Paths from and to the ports of the top are left out, because the unit runs time them.

The top run has not been run, so no path between units has been timed and this section gives no figure. Its parts were checked separately: slang elaborates the top with both boxes and the macro mapping, and the timing script was run on the encoder's synthesized netlist, with the encoder's submodules standing in for units.

Gate-level checks
-----------------

Two targets check the netlists of the lane layout (``make pnr PNR_UNITS=lane``) against the RTL. Neither is part of ``make ci``, because both need the flow's results in ``build/pnr/lane/results/asap7/alf_lane/base``. Both read the cell functions from the slow-corner (SS) Liberty files of the ASAP7 platform under ``FLOW_HOME`` and fail if the netlist or a Liberty file is missing.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Target
     - What it checks
     - Netlist
   * - ``make lane-gate``
     - The lane unit test (``alf_lane_tb`` with the C model) runs on the netlist instead of the RTL and must match the model on every output, as the RTL does. The netlist is flattened onto the cell functions with Yosys, the physical-only cells (tap, filler and decap) are removed, and Verilator builds the testbench with unique random initial values (``--x-initial unique``, ``+verilator+rand+reset+2``). The target fails unless the summary line shows no failed check.
     - ``6_final.v`` when it exists, else ``1_2_yosys.v``, or ``LANE_NETLIST``. The netlist used is printed.
   * - ``make lane-lec``
     - Sequential equivalence of the synthesized netlist and the RTL. Each side is placed in the harness ``alf_lane_lec``, which holds the lane in reset in the first cycle, and Yosys builds a miter of the two with every flip-flop starting at zero. ABC (``dprove``) must prove the miter output constant. A proof that does not finish within ``LEC_TIMEOUT`` seconds (1,800 by default) fails.
     - ``1_2_yosys.v``, or ``LANE_SYNTH_NETLIST``

The harness resets the lane in the first cycle because the netlist keeps some reset flip-flops inverted (``DFFASRHQNx1`` stores QN), so a zero initial value on both sides would not be the same state.

Gate-level results
~~~~~~~~~~~~~~~~~~

Both checks were run on the synthesized netlist (``1_2_yosys.v``) of a layout of the present lane RTL. Detailed routing had not finished, so ``make lane-gate`` has not run on the routed netlist (``6_final.v``).

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Target
     - Result
     - Run time
   * - ``make lane-gate``
     - Passed, 117,849 checks and none failed (seed 1, 300 runs, 602 windows). The flattened netlist has 128,062 gates.
     - 31 s to flatten, about 4 minutes to build, 3 s to run
   * - ``make lane-lec``
     - Not decided, so failed. The miter holds 7,387 flip-flops and 139,494 AND nodes. ABC found no difference in the first three cycles, but signal correspondence matched only about 1,400 of the flip-flop pairs, so the induction did not close, and ``dprove`` had not finished after 15 minutes, when it was stopped. The run to the 1,800-second limit has not been made.
     - About 2 minutes to build the miter, then more than 15 minutes of proof

What was not run
----------------

The following was not run or did not finish:

* Placement of the engine and rate recovery. The engine (475,539 cells with the boxes) was stopped during floorplan after 10 minutes, and rate recovery was stopped after synthesis to leave room for the smaller units. Both were timed on their synthesized netlists only, which leaves out wire delay.
* Timing at the fast corner, hold timing, clock tree synthesis, routing and a full layout (``make pnr``).
* The whole decoder as one netlist, which holds 128 lanes and would be several million cells.
* The top run (``make synth-top``), and with it every path between two units.
* Paths into a lane from the engine beyond the box registers, which the lane run covers with its input delay only.
* Simulation of the netlists of every unit except the lane, with or without the macros, and of the routed lane netlist.
