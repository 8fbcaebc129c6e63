Synthesis and timing
====================

We synthesize with the OpenROAD flow scripts on ASAP7 at the WC corner, with ``core_clk`` at 2,604 ps (384 MHz) and ``adc_clk`` at 20,000 ps (50 MHz). One configuration (``syn/config.mk``) and one SDC (``syn/constraint.sdc``) serve the builds and every unit run on its own. Yosys reads the sources through slang, RAMs above 4,096 bits go to the fakeram and fakeregfile macros through the RAM wrappers, and ABC maps all logic against the core period, including the ADC-domain logic.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make synth``
     - synthesis of the head build with every unit kept as a module, then OpenSTA on the netlist (ideal clocks, no wires, data pins) and a per-unit cell and area table
   * - ``make place PLACE_UNIT=ctg_ifm``
     - one unit through synthesis, floorplan, global placement, repair_design, detailed placement and the flow's repair_timing, then OpenSTA with placement parasitics and ideal clocks at WC and BC
   * - ``make place PLACE_UNIT=ctg_adc_halfband_filter PLACE_PARAMS="LANES 1"``
     - the same for a unit at a reduced size, through its top parameters

Clock tree synthesis and routing are not run by either target. A unit run gives its ports the budgets of the SoC boundary (30% of the period on each side), so its reports also give the worst slack between registers.

Head build
----------

``make synth`` on the tree at the halfband change (commit 80dc4d6) took 4,903 s on a shared machine. The build has 898,540 cells and 209,031 um\ :sup:`2`, against 1,014,773 cells and 223,060 um\ :sup:`2` before the change.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
   * - ctg_adc
     - 387,216
     - 52,792
     - 0
   * - ctg_rfft
     - 295,716
     - 116,439
     - 282
   * - ctg_ifm
     - 117,280
     - 16,957
     - 24
   * - ctg_seq
     - 40,064
     - 5,945
     - 0
   * - ctg_tmg
     - 23,685
     - 3,638
     - 0
   * - ctg_out
     - 19,910
     - 11,314
     - 32
   * - ctg_bfp
     - 14,659
     - 1,942
     - 0
   * - top level
     - 10
     - 1.9
     - 0

The area of a unit includes its macros. The halfband stages of ctg_adc hold no multiplier now. Their shared filter costs about 6,900 cells per lane component (13,864 cells for the two components of one lane in the reduced run below), so about 222,000 of the 387,216 cells of ctg_adc, and the sample lines, the beat FIFO and DC removal make up the rest. Of its 43,000 flops, 24,576 are the sample lines and 8,224 the crossing FIFO.

Timing of the synthesized head build, before placement:

.. list-table::
   :header-rows: 1

   * - Clock group
     - Worst setup slack, WC (ps)
   * - adc_clk
     - +11,982
   * - core_clk to adc_clk
     - +2,421
   * - adc_clk to core_clk
     - +2,261
   * - core_clk
     - -3,210,708

The core_clk figure comes from the range FFT's unbuffered nets of several thousand loads, as before the change (this tree predates the fanout cuts in the range FFT). Of the 28,421 failing core_clk endpoints, 647 pass through no net of fanout over 32. They are all in the read side of ``ctg_fifo_async``: 520 in the beat FIFO of ctg_adc and 127 in the descriptor FIFO of ctg_tmg, worst -631 ps, from the read gate state (``u_rd_gate.state[0]``) through the read load to the pointer and the 514 data flops of the output register. The descriptor FIFO passes after placement in the ctg_tmg run below (+1,949 ps between registers), and the beat FIFO was not placed. Hold at BC misses by 2 ps on core_clk.

Units after placement
---------------------

Each unit was run with ``make place`` on one core. The slack is the worst setup slack at WC after the flow's repair_timing, with placement parasitics and ideal clocks.

.. list-table::
   :header-rows: 1

   * - Unit
     - Run
     - Placed instances
     - core_clk (ps)
     - adc_clk (ps)
     - Crossings (ps)
     - Between registers (ps)
     - Failing endpoints
   * - ctg_tmg
     - whole unit
     - 29,210
     - +1,409
     - +13,741
     - +1,770 and +2,316
     - +1,949 core, +18,186 ADC
     - 0
   * - ctg_seq
     - whole unit
     - 49,784
     - +759
     - 
     - 
     - +1,010
     - 0
   * - ctg_out
     - whole unit
     - 25,184
     - +797
     - 
     - 
     - +1,504
     - 0
   * - ctg_bfp
     - whole unit
     - 15,413
     - +731
     - 
     - 
     - +1,297
     - 0
   * - ctg_adc_halfband_filter
     - LANES = 1, two of the 32 lane components
     - 15,027
     - 
     - +7,743
     - 
     - +18,266
     - 0
   * - ctg_adc
     - whole unit
     - not placed
     - 
     - 
     - 
     - 
     - 
   * - ctg_ifm
     - whole unit
     - stopped in macro placement
     - 
     - 
     - 
     - 
     - 
   * - ctg_rfft
     - whole unit, commit b871c9b
     - stopped in macro placement
     - 
     - 
     - 
     - 
     - 

The crossings are core_clk to adc_clk and adc_clk to core_clk against their one-period bound. Hold passes at both corners in every placed unit. The worst unit paths start or end at ports: ``bfp_out_record_ready`` to ``rfft_bfp_bin_ready`` in ctg_bfp is combinational through the unit, and ``m_axis_tready`` reaches the prefetch RAM of ctg_out in the same cycle. Both meet their budgets. The worst paths between registers are the chirp-end registers into the frame counters in ctg_seq, the exponent into the mantissa rounding in ctg_bfp, and the read pointer into the output register of the descriptor FIFO in ctg_tmg. In the halfband filter the worst is a pre-added pair into a partial sum, about 1.7 ns of the 20 ns ADC period.

What was not run
----------------

* Clock tree synthesis, routing and timing after routing were not run for any unit, so there is no ``make pnr`` target.
* ctg_adc was not placed as a whole. Its own synthesis gives 384,136 cells and 52,184 um\ :sup:`2`. Synthesis and floorplan took an hour on one core, and the run was stopped early in global placement (overflow 0.96) because it could not finish in the time. The halfband filter was placed at one lane instead, and the rest of the unit is covered only by the head build's timing before placement, including the beat FIFO paths above.
* ctg_ifm (117,012 cells in its own synthesis) and ctg_rfft (256,644 cells and 113,896 um\ :sup:`2` at commit b871c9b) were started last. Both finished synthesis and the initial floorplan (about 28 and 35 minutes on one core) and were stopped in macro placement, because global placement could not finish in the time. Neither has a timing figure after placement.
* The head build was synthesized once, at the halfband change. The synthesis time is not comparable with the earlier 65 minutes, because the machine was shared with other jobs.
* A variant of the filter with offset-binary terms (every term a narrow unsigned value and one constant) cut the filter from 200,405 to 177,077 generic gates before technology mapping, 12% fewer. It was not taken further.
