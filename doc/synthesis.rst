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

The arrays below 4,096 bits that are forced onto macros are the four RAMs of the scheduler (descriptors, parameter-set snapshots, and the reorder entries and results) and the row copy of each class in the hard-decision store.

A macro's read data is defined only in the cycle after a read. The behavioral array holds it until the next read, so a user that samples it later passes the plain simulation and fails on silicon. The simulation models in ``dv/ram`` have the macros' own module and port names and follow their Liberty files:

* a read or a write takes effect at the rising clock edge, and there is no write mask (a register file with a mask bit low is flagged);
* the read data in every cycle that does not follow a read, including the cycle after a write of a single-port macro, is a fresh random word;
* a register-file read of the word that is written in the same cycle returns a random word, because the Liberty file gives it no result.

Verilator has no unknown value, so the random word stands in for it and turns a late sample into wrong bits, which the bit-exact checks of the tests catch. Every test of a RAM user that has a macro in its build has a macro variant that defines ``ALF_RAM_MACROS`` and adds the models (file list ``dv/ram/ram.f``), and ``make test`` runs them all. Each variant is a second build of its test, and the table gives the wall time of that build with two compile jobs, measured on the shared machine. Together they add about 15 minutes of build time, most of which runs beside the other tests under ``make -j``. The rate recovery test needs no variant, because its one RAM (the job table of 2,160 bits) stays an array.

.. list-table::
   :header-rows: 1

   * - Macro variant
     - RAM users with a macro in the build
     - Build time
   * - ``make -f dv/unit/sched/sched.mk sched-test-macro``
     - descriptor store, snapshots, reorder entries and results
     - 1.5 min (two configurations)
   * - ``make -f dv/unit/engine/engine.mk engine-test-macro`` (4 lanes)
     - channel buffers, extrinsic and reuse memories, metric stacks, hard-decision row copies
     - 1.3 min
   * - ``make -f dv/unit/loader/loader.mk loader-test-macro``
     - channel loader banks
     - 0.8 min
   * - ``make -f dv/unit/harq/harq.mk harq-test-macro``
     - HARQ source and sum buffers
     - 3.2 min
   * - ``make -f dv/unit/enc/enc.mk enc-test-macro``
     - encoder natural buffers
     - 2.8 min
   * - ``make -f dv/tb/tb.mk tb-test-macro``
     - every RAM of the reduced configuration
     - 5.1 min

In these tests the channel loader was the only user that sampled late. When its output stage was held, a row read from a bank waited in the pipeline and was taken from the bank outputs in a later cycle. The loader now reads a held row again in every cycle of the hold, so its data is always from the cycle before. No latency changed.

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
     - 60,409 (12 of them register files)
     - -183.5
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

The lane row comes from an earlier run of the same configuration with the timing-driven placement passes switched on, read after global placement. The engine's hierarchy gives the sizes of the units inside it: two address generators of 7,182 and 6,865 cells, the read and write bank networks of 27,056 and 27,086 cells, the hard-decision bank network of 4,411 cells, two CRC units of 9,283 cells, the boundary store of 107,126 cells, the hard-decision store of 130,067 cells and the two metric stacks of 38,184 and 34,081 cells around their macros.

Rate recovery is 211,370 cells, and the hard-decision store and the boundary store of each engine were above 100,000 cells before the changes in Engine stores. The scheduler was 109,824 cells in an earlier run, of which 69,747 were its four one-read one-write RAMs built from flip-flops. Those four RAMs are now register files, and the scheduler is 60,409 cells, 12 of which are the macros (nine ``fakeregfile_32x46`` for the descriptors and snapshots, three ``fakeregfile_64x64`` for the reorder entries and results).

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

Engine stores
-------------

The hard-decision store keeps two buffers of four class arrays, 64 rows of 32 bits each (16,384 bits), in flip-flops. The D2 write-back writes one row of every class across all windows in a cycle, while the reader takes up to 16 rows of one window per beat, and no RAM serves both orientations. The cells of the store were in the read paths across the array, and three of them read every bit: the column select of the reader (a 64-to-1 selection per row and class), the first rows of the next two windows, and the old row of the stability compare (a 128-to-1 selection per bit). The changes below keep every output bit and every latency.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Change
     - Detail
   * - Stability compare
     - Each class keeps a row copy of both buffers in a register file (``fakeregfile_128x64``), written with the array. The row to be overwritten is read from the copy in the cycle before its write, and a row written in that same cycle is forwarded from a register. This removes the 128-to-1 read of the array.
   * - Column select
     - The buffer and the lane are decoded once into one-hot selects, and each column bit is an AND-OR over them, which maps to fewer cells than a multiplexer tree.
   * - Quad placement
     - The rows of each source are aligned by one shifter per class instead of one multiplexer per quad.
   * - Second next window
     - Only rows 0 to 6 of the window after next are read, because a window holds at least eight rows (asserted), so a beat never reaches further.

The boundary store holds 12,288 bits (two constituents, forward and backward, 32 lanes of eight 12-bit metrics), and nearly all of its cells are in the next-state and output selection of each bit. Each bit now takes one AND-OR of its sources (the captured value, its own value, and the neighbouring or wrapping lane), with the selects decoded once per lane, and each init output bit takes one AND-OR over the two constituents.

.. list-table::
   :header-rows: 1

   * - Store
     - Cells before
     - Cells after
     - Make target of the figure after
   * - Hard-decision store (``alf_hd_store``)
     - 130,067
     - 79,954 (4 of them register files)
     - ``make synth SYNTH_UNITS=hd_store``, synthesis step
   * - Boundary store (``alf_boundary``)
     - 107,126
     - 90,616
     - ``make synth SYNTH_UNITS=boundary``, synthesis step

The figures before come from the engine's hierarchy in ``make synth SYNTH_UNITS=engine``, and the figures after from each store synthesized as a unit of its own. Both leave out the kept submodules of the hard-decision store, its bank network (4,195 cells) and its CRC unit (9,258 cells), so the unit's total is 93,407 cells. The engine has not been synthesized again with the new stores. The engine tests at 4 and 32 lanes (``make -f dv/unit/engine/engine.mk engine-test engine-test-32``) still match the model on every bit, with a half-iteration of 151 cycles and a block of 1,813 cycles at K = 8,192.

Failing paths
-------------

Rate recovery and the scheduler have negative slack. Their fixes are proposed here, and the one of rate recovery is left to its owner.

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
   * - Scheduler
     - From the head pointer ``u_fetch`` ``head_slot`` through the head lookup, the dispatch choice and ``fire`` to the HARQ hazard entries (``u_hazard`` ``entries``). About 560 ps of the path are repair buffers for wire length and slew on the ``head_slot`` net and 310 ps on the ``fire`` net. Both nets now also drive the read address and enable pins of the descriptor and snapshot register files. The macro placement itself was not examined.
     - -183.5
     - 29
     - Drive the register-file read ports from registers of their own: register the read address and enable at dispatch and read one cycle later, with the job built one stage later, so that ``head_slot`` and ``fire`` only drive local logic.

The channel loader registers each group in an input stage, registers the chunk, bank enables and bank addresses computed from it, and rotates and writes the data in the next cycle, so no path runs from its input ports to the bank write data. Its worst path after placement is on the copy side, from ``copy_sel`` through the job multiplexer to ``ld_job`` (+47.7 ps, 13 levels).

The other units have positive slack at the step given in the table. The scheduler's earlier +26 ps was on the read of its descriptor RAM, from ``head_slot`` through the 16-entry read multiplexer of the flip-flop array. That multiplexer is gone with the register files, but the placed run above is limited by the buffering of the dispatch nets that drive the macro read ports. Note that the descriptor store (260 bits by 16) and the reorder entries (65 bits by 64) are now above 4,096 bits and would map onto macros without ``FORCE_MACRO`` as well, so the earlier figure no longer describes the present RTL. The worst paths of every unit are in the ten-path summary of its timing report.

What was not run
----------------

The following was not run or did not finish:

* Placement of the engine and rate recovery. The engine (475,539 cells with the boxes) was stopped during floorplan after 10 minutes, and rate recovery was stopped after synthesis to leave room for the smaller units. Both were timed on their synthesized netlists only, which leaves out wire delay.
* Timing at the fast corner, hold timing, clock tree synthesis, routing and a full layout (``make pnr``).
* The whole decoder as one netlist, which holds 128 lanes and would be several million cells.
* Paths into a lane from the engine beyond the box registers, which the lane run covers with its input delay only.
* Simulation of the netlists. The RTL runs with the macro models (see RAM macros), but no netlist has been simulated.
* The engine with the new hard-decision and boundary stores. Its row above comes from the run before those changes.
* Floorplan, placement and timing of the two stores as units of their own. Only their synthesis step was run, for the cell counts.
