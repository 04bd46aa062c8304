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
     - 215,029
     - +199
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=rate_rec``
   * - Stream matcher with the parameters of rate recovery
     - ``alf_stream_match``
     - 12,183
     - +268
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=rr_match``
   * - Bit-stream matcher of the encoder
     - ``alf_enc_match``
     - 3,087
     - +492
     - slow (WC)
     - global placement and placement repair (``3_4_place_resized``)
     - ``make synth SYNTH_UNITS=enc_match``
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

The stream matcher runs alone with the parameters of rate recovery (16 entries, 512-bit beats of 64 LLRs, 15-bit lengths) and a one-bit payload in place of the seven bits that rate recovery keeps, so its item and report outputs carry the 20 % output delay instead of going into the depuncturing pipeline. The encoder's matcher runs as ``alf_enc_match`` with its three entries.

The sizes of three units stand out. Rate recovery is 215,029 cells (see Rate recovery area), the hard-decision store and the boundary store of each engine are above 100,000 cells, and the scheduler is 109,824 cells, of which 69,747 are its four one-read one-write RAMs of 4,096 bits or less, built from flip-flops. Mapping those four RAMs onto the register-file macros would remove most of that.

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

Rate recovery area
------------------

Rate recovery is 215,029 cells after synthesis (``make synth SYNTH_UNITS=rate_rec``, read from the flow's ``synth_stat.txt``). The table gives each part's share, with the RAM macros of the job RAM counted as one cell each.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Flip-flops
     - Area (um\ :sup:`2`)
     - Share of cells
   * - Depuncturing pipeline without the scale (``u_depunct``)
     - 133,161
     - 7,864
     - 14,795
     - 62 %
   * - Scale and clip, eight slices (``u_depunct.g_scale``)
     - 30,662
     - 1,600
     - 3,762
     - 14 %
   * - Plan table and queue of packet owners (top level)
     - 25,645
     - 4,701
     - 3,569
     - 12 %
   * - Stream matcher (``u_match``)
     - 12,373
     - 2,278
     - 1,760
     - 6 %
   * - Group queue (``u_out_fifo``)
     - 10,469
     - 2,384
     - 1,598
     - 5 %
   * - Length plan (``u_plan``)
     - 2,708
     - 470
     - 412
     - 1 %
   * - Job RAM (``u_job_ram``, ten ``fakeregfile_32x46``)
     - 11
     - 0
     - 824
     - 0 %
   * - Total
     - 215,029
     - 19,297
     - 26,720
     - 100 %

Most of the depuncturing pipeline is selection logic. Each of the 64 positions of a group selects its three channel values from the part of the beat it can start in (up to 65 values), and the six-stage rotation onto the group position moves 128 records of 18 bits. The flip-flops of the top level are exactly the plan table (16 plans of 179 bits) and the queue of packet owners (4 jobs of 457 bits).

The cuts below change no output bit. None of them was applied, and their savings were not measured.

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Cut
     - Change
     - Saving
   * - Expansion network for the channel values
     - Position q takes its values from index(q), and index(q+1) = index(q) + kept(q). Build the selection as a log-depth expansion network over the 192 value slots of a group, steered by the prefix sums that stage 4 already registers, instead of one wide multiplexer per position.
     - Most of the per-position multiplexers, the largest block of the pipeline
   * - Owner jobs from the job RAM
     - Keep a table entry until its job's end mark has left, and read the job for the group output from the job RAM by slot instead of copying it into the queue of packet owners. Intake may then stall longer on a full table, but no output bit changes.
     - 1,828 flip-flops and the read multiplexer of the queue
   * - Narrow scale products
     - Register only the product bits that survive the rounding and clip to six bits, together with a saturation flag per LLR, instead of the full 17-bit products.
     - 384 flip-flops

Failing paths
-------------

Every unit in the table now has positive slack. Rate recovery missed timing by 179 ps on its earlier synthesized netlist, on a path from ``s_tkeep`` through the LLR count of a last beat, the comparison with the planned length and the beat classification to the stream ready and the table pointers (34 levels). Its matcher has since been replaced by ``alf_stream_match``, which captures every beat in a register together with the item count of a last beat, classifies it from flip-flops in the next cycle, and drives ``s_tready`` from a flip-flop (see the Microarchitecture document, section Stream matcher). The matcher alone has +268 ps after placement (``make synth SYNTH_UNITS=rr_match``). Its worst path runs from the head pointer through the table multiplexers and the classification to the item status (21 levels), and the capture path from ``s_tkeep`` through the item count to its register has +508 ps (19 levels). The encoder's matcher has +492 ps, on a path from the head pointer to the buffer write enable (18 levels).

Rate recovery as a whole then failed by 689 ps after placement. Its ten worst endpoints were all product registers of the scale stage, on a path from the LLR scale in the stage-1 register of the depuncturing pipeline (``u_depunct`` ``it1``), which fed the multipliers of all 64 LLRs, through a chain of 15 buffers (2.1 ns). The scale stage is now eight slices of eight LLRs, and each slice loads its own copy of the scale from the item as it enters stage 1, in the same cycle and under the same enable as ``it1``. Every copy therefore equals ``it1``'s scale (asserted), no bit and no latency changes, and the copies sit in separate slice instances because synthesis merges equal flip-flops within one module.

Rate recovery now meets timing with +199 ps after placement (``make synth SYNTH_UNITS=rate_rec``). Its worst path runs from the matcher's head pointer through the item and the job RAM read address to the job RAM macros (27 levels), and the next from the front register's valid flag to the stage-1 register of the pipeline (+206 ps, 21 levels).

The channel loader registers each group in an input stage, registers the chunk, bank enables and bank addresses computed from it, and rotates and writes the data in the next cycle, so no path runs from its input ports to the bank write data. Its worst path after placement is on the copy side, from ``copy_sel`` through the job multiplexer to ``ld_job`` (+47.7 ps, 13 levels).

The other units have positive slack at the step given in the table. The scheduler is the closest, at +26 ps after placement, on the read of its descriptor RAM (from ``u_fetch`` ``head_slot`` through the 16-entry read multiplexer of the flip-flop array to ``rdata``, 26 levels). A register-file macro for that RAM, or a read address registered one cycle earlier, would give it margin. The worst paths of every unit are in the ten-path summary of its timing report.

What was not run
----------------

The following was not run or did not finish:

* Placement of the engine. The engine (475,539 cells with the boxes) was stopped during floorplan after 10 minutes and was timed on its synthesized netlist only, which leaves out wire delay.
* The units ``rr_plan`` and ``rr_depunct`` of the configuration, which take the length plan and the depuncturing pipeline through the flow alone. Rate recovery placed whole in 37 minutes, so they were not needed.
* Timing at the fast corner, hold timing, clock tree synthesis, routing and a full layout (``make pnr``).
* The whole decoder as one netlist, which holds 128 lanes and would be several million cells.
* Paths into a lane from the engine beyond the box registers, which the lane run covers with its input delay only.
* Simulation of the netlists, with or without the macros.
