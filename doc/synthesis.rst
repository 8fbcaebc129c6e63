Synthesis and timing
====================

We synthesize with the OpenROAD flow scripts on ASAP7 at the WC corner, with ``core_clk`` at 2,604 ps (384 MHz) and ``adc_clk`` at 20,000 ps (50 MHz). One configuration (``syn/config.mk``) and one SDC (``syn/constraint.sdc``) serve both builds and every unit run on its own. Yosys reads the sources through slang, RAMs above 4,096 bits go to the fakeram and fakeregfile macros through the RAM wrappers, and ABC maps all logic against the core period, the ADC-domain logic included.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make synth``
     - synthesis of the head build with every unit kept as a module, then OpenSTA on the netlist (ideal clocks, no wires, data pins) and a per-unit cell and area table
   * - ``make synth SYNTH_BUILD=full``
     - the same for the full build, with the back-end units kept as modules too
   * - ``make synth-unit SYNTH_UNIT=ctg_dfft``
     - one unit alone with the full build's sources, with the same report (``SYNTH_PARAMS`` sets top parameters, ``"FULL 1"`` for ctg_seq)
   * - ``make place PLACE_UNIT=ctg_ifm``
     - one unit through synthesis, floorplan, global placement, repair_design, detailed placement and the flow's repair_timing, then OpenSTA with placement parasitics and ideal clocks at WC and BC
   * - ``make place PLACE_UNIT=ctg_adc_halfband_filter PLACE_PARAMS="LANES 1"``
     - the same for a unit at a reduced size, through its top parameters
   * - ``make pnr PNR_UNIT=ctg_bfp``
     - one unit through the whole flow: placement and repair, clock tree synthesis, global and detailed routing, fill and the flow's final report with OpenRCX extraction, then OpenSTA with the extracted parasitics and propagated clocks at WC and BC

Clock tree synthesis and routing are run only by ``make pnr``, and DRC and LVS sign-off by no target. A unit run gives its ports the budgets of the SoC boundary, 30% of the period on each side with at least 5% before an input changes, so its reports also give the worst slack between registers. Every port delay is taken from the clock pin of one register of the unit (see Port delays).

Recovery and removal are checked at the asynchronous clear pins of every register, at WC and BC, after placement and after routing. In a build the reset ports feed only the reset synchronizers and carry a false path, and the paths from the synchronizer outputs are timed. A unit takes its resets from those outputs, so in a unit run the reset ports get input delays like other inputs and no false path, and the unit's reset tree is timed from them. Timing before placement uses ideal clocks and no wires. The paths from the reset synchronizers, recovery and removal included, run through nets that nothing buffers before placement, so they are counted in the reports and left out of every figure below. The fanout that a path report gives counts the loads of one hierarchical segment of a net, so across kept units it understates the load.

Head build
----------

The head build was last synthesized on commit 429f7cf (``make synth``, 2,781 s of synthesis with a peak of 3.6 GB, on eight cores shared with two layouts and CI, ``syn/reports/synth_head.txt``). The netlist has 863,899 cells, 208,898 um\ :sup:`2` and 338 macros (314 fakeregfile_128x64 and 24 fakeregfile_32x46).

.. list-table:: Units of the head build at 429f7cf
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
   * - ctg_adc
     - 379,380
     - 52,515
     - 0
   * - ctg_rfft
     - 262,382
     - 114,985
     - 282
   * - ctg_ifm
     - 122,455
     - 17,994
     - 24
   * - ctg_seq
     - 42,628
     - 6,200
     - 0
   * - ctg_tmg
     - 23,947
     - 3,775
     - 0
   * - ctg_out
     - 16,585
     - 11,227
     - 32
   * - ctg_bfp
     - 16,512
     - 2,200
     - 0
   * - top level
     - 10
     - 1.9
     - 0

The area of a unit includes its macros. ctg_adc holds 32 lane components, each with its own halfband filter and sample lines. The shared filter of a lane component costs about 6,900 cells (13,864 cells for the two components of one lane in the placed run below).

.. list-table:: Head build at 429f7cf, timing before placement
   :header-rows: 1

   * - Clock group
     - Setup WC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
   * - core_clk
     - +389.2
     - +1,096.9
     - +47.7
     - -2.0
   * - adc_clk
     - +13,861.5
     - +13,935.6
     - +67.2
     - +30.8
   * - core_clk to adc_clk
     - +2,414.1
     - +2,518.7
     -
     -
   * - adc_clk to core_clk
     - +2,301.8
     - +2,464.1
     -
     -

No setup endpoint fails once the paths from the reset synchronizers are left out. Those paths, recovery at the clear pins included, fail at 30,946 endpoints at WC (worst -58.7 ns), because each reset net drives tens of thousands of clear pins without a buffer before placement. The build's reset trees are timed after placement only in the unit layouts, from the reset ports (Units after routing). Hold misses by 2.0 ps at BC at the register-file macros, as in every netlist (see Clock tree and hold repair).

The run on commit 04e819e, before the fixes of the design review's XF3 to XF8, had 866,988 cells with the same core_clk setup slack at WC and counted only the 52 reset paths to data pins.

The run before, on commit a639d21, had 849,421 cells, 206,119 um\ :sup:`2` and 338 macros, with ctg_adc at 377,606 cells. It failed core_clk by up to -6,803 ps at 962 endpoints, all on one path from the output-valid copies of the beat FIFO in ctg_adc through the admission logic of ctg_ifm to the output register of the descriptor FIFO in ctg_tmg. That path went away with the registered inputs of ctg_ifm (077b493), the crossing FIFOs that load their output register only while it is empty (ac1c780) and ``adc_ifm_ready`` from a flop of ctg_ifm (09875b8). The first run, on commit 80dc4d6, had 898,540 cells.

Full build
----------

The full build was last synthesized on commit 89e4be2 (``make synth SYNTH_BUILD=full``, 10,858 s of synthesis and 3 h 8 min in all, peak 7.7 GB, on eight shared cores, ``syn/reports/synth_full.txt``). The netlist has 1,981,184 cells, 614,621 um\ :sup:`2` and 1,190 macros. Of the earlier runs, the one on aa695f8 was stopped by the out-of-memory killer in technology mapping, the one on 5871d11 failed core_clk by up to -13,892 ps at 26,823 endpoints, and the one on 7f5c1ca by up to -13,590 ps at 980 endpoints. Those paths were table writes, a cube write buffer, the Doppler write-back and the read advance of the crossing FIFOs, and the RTL has registered all of them since.

.. list-table:: Full build at 89e4be2, timing before placement, ideal clocks, data pins
   :header-rows: 1

   * - Clock group
     - Setup WC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Hold BC (ps)
   * - core_clk
     - -578.4
     - +1,480.2
     - +47.7
     - -2.0
   * - adc_clk
     - +13,862.6
     - +13,935.8
     - +67.2
     - +30.8
   * - core_clk to adc_clk
     - +2,408.3
     - +2,516.2
     - 
     - 
   * - adc_clk to core_clk
     - +2,301.8
     - +2,464.1
     - 
     - 

core_clk fails at 17 endpoints only, the output-valid copies of the beat FIFO's read side in ctg_adc (``rd_out_valid_copy_q``, one per 32-bit group). The path starts at the blanking state of ctg_ifm (``u_blank.tail_count_q``) and forms ``adc_ifm_ready`` through eight gates and two buffers. The logic takes about 600 ps. The rest is the slew of the ready net as it enters ctg_adc, 13.3 ns at the first gate there, because nothing buffers a net across kept units before placement, and that of the one gate that drives all 17 copies (2.5 ns). Since commit 09875b8 ``adc_ifm_ready`` comes from a flop of its own in ctg_ifm, with a spare beat register behind the input register, so the path is gone from the RTL. The full build has not been synthesized since 89e4be2, so its core_clk figure on the current RTL is not known. The head build on 04e819e, which holds the same change, has no failing core_clk endpoint. Hold misses by 2.0 ps at BC at the register-file macros.

The run at 89e4be2 also predates the inputs registered last (9d54c4e, 36e2f85, 36992fa, ae0d92a, 3f7f309 and 0e720be), the skid buffer groups (3a8e059, 574d9cb and e43d619) and the port stage of the cube's record and write-back ports, which 6ca84a6 added and e43d619 removed again. These changes were checked by unit synthesis and load counts only.

.. list-table:: Units of the full build at 89e4be2
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
   * - ctg_aoa
     - 615,567
     - 221,109
     - 435
   * - ctg_adc
     - 371,796
     - 51,892
     - 0
   * - ctg_dfft
     - 287,526
     - 128,772
     - 320
   * - ctg_rfft
     - 262,893
     - 114,954
     - 282
   * - ctg_cfar
     - 156,948
     - 36,043
     - 57
   * - ctg_ifm
     - 121,655
     - 17,770
     - 24
   * - ctg_cube
     - 57,251
     - 27,986
     - 72
   * - ctg_seq
     - 51,786
     - 7,787
     - 0
   * - ctg_tmg
     - 24,324
     - 3,771
     - 0
   * - ctg_bfp
     - 16,204
     - 2,166
     - 0
   * - ctg_out_list
     - 15,201
     - 2,368
     - 0
   * - top level
     - 33
     - 4.0
     - 0

Units synthesized alone
-----------------------

Every unit of the full build was synthesized alone with ``make synth-unit``, with its ports at the SoC budgets. The first column is the tree on which the failing paths were found (aa695f8), and the others give the unit after its timing changes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Before: worst setup (ps), failing endpoints
     - After: commit
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Worst setup (ps)
     - Failing endpoints
   * - ctg_adc
     - +1,552, 0
     - 8c9d24d
     - 378,729
     - 52,353
     - 0
     - +1,262
     - 0
   * - ctg_ifm
     - -204, 107
     - 8c9d24d
     - 114,085
     - 16,661
     - 24
     - +530
     - 0
   * - ctg_rfft
     - -265, 192
     - f864599
     - 257,412
     - 113,993
     - 282
     - +387
     - 0
   * - ctg_bfp
     - +878, 0
     - aa695f8
     - 14,303
     - 1,899
     - 0
     - +878
     - 0
   * - ctg_seq (FULL 1)
     - +1,300, 0
     - 5871d11
     - 48,132
     - 7,440
     - 0
     - +1,300
     - 0
   * - ctg_tmg
     - +1,556, 0
     - 5871d11
     - 23,764
     - 3,623
     - 0
     - +1,556
     - 0
   * - ctg_cube
     - -565, 7
     - f864599
     - 45,932
     - 26,268
     - 72
     - +856
     - 0
   * - ctg_dfft
     - -3,502, 2,078
     - c16f3a2
     - 287,913
     - 128,511
     - 320
     - +799
     - 0
   * - ctg_cfar
     - -2,412, 195
     - 5871d11
     - 158,853
     - 36,161
     - 57
     - +265
     - 0
   * - ctg_aoa
     - -10,862, 258 (earlier tree, before its fanout cuts)
     - c16f3a2
     - 624,652
     - 219,851
     - 435
     - +334
     - 0
   * - ctg_out_list
     - +1,047, 0
     - aa695f8
     - 14,467
     - 2,018
     - 0
     - +1,047
     - 0

The units add up to 1,968,242 cells, 608,777 um\ :sup:`2` and 1,190 macros, within 0.5% of the whole build. Hold before placement is positive at both corners in every unit but ctg_ifm, where one flop into a register-file macro's write-data pin misses by 2 ps at BC. adc_clk and the crossings keep at least +2,328 ps in ctg_adc and ctg_tmg. A path that crosses a unit boundary is checked here only against the port budgets with an ideal driver, which is why these runs show no failure where the whole build failed.

The failing paths had one cause in common. A flop drove the address, write-mask or select pins of many RAM macros, usually because the RAM wrapper packed two narrow words into one macro row and drove both halves' write masks from the word bit of the address. We removed them as follows:

* The synchronous FIFO and the register-file wrapper keep a copy of the read and write addresses per 32-bit group of data, the single-port wrapper picks its read bank with a registered one-hot select per output group, and the asynchronous FIFO loads its wide output register per 32-bit group from its own read-side copies.
* ctg_ifm takes its interference settings from registers loaded from the selected bank every cycle, so the bank multiplexer leaves the running-average loop.
* Each lane pair of the chirp buffer in ctg_rfft registers its own read rows, and the window table registers its writes once per copy.
* The corner-turn ring of ctg_dfft is built of 52-bit column RAMs with their own controls, and the write-back staging holds 64-bit words with no write mask. The Doppler phase is one cycle longer.
* Each copy of the Doppler row buffer in ctg_cfar is one RAM per row with its own write address and enable.
* The power RAM rows of ctg_aoa hold two whole vectors and are written without a mask.

Every copy is marked ``(* keep *)``, because Yosys merges equal flops otherwise, and was found in the netlists. The unit suites, the CI cases of both builds, ``make target3`` and ``make target4`` gave the same results after the changes, apart from the longer Doppler phase (see :doc:`units/dfft`).

The shipped ctg_cube has 56,293 cells with +612 ps on commit a9c213f, and the shipped ctg_seq 51,988 cells with +1,360 ps on commit 3f7f309 (43,290 at FULL 0).

Input loads
-----------

A unit run drives its inputs ideally, so it cannot show an input that loads many pins of the unit in the same cycle. ``make loads LOADS_UNIT=...`` (``scripts/unit_loads.sh``) reads one unit with Yosys, macros as black boxes and memories as flops, maps it to generic gates and prints, for the largest bit of each input port, its direct loads and the flops and macro pins it reaches in the same cycle. The direct loads are what the driving flop in another unit carries before placement.

Every input that reached more than 32 pins on commit a639d21 was then registered inside the receiving unit. The table gives the largest reach of each unit before and after, each counted on the commit before the change and on the commit of the change.

.. list-table:: Inputs registered after a639d21
   :header-rows: 1

   * - Unit
     - Inputs registered
     - Largest reach before
     - Largest reach after
     - Commits
   * - ctg_adc
     - pins, window and settings, with a copy per lane
     - 1,664 (``tmg_adc_cfg``)
     - 16
     - d97fe04
   * - ctg_tmg and ctg_adc
     - the ready of ctg_ifm at the read side of the descriptor and beat FIFOs
     - every read-register enable
     - 13
     - ac1c780
   * - ctg_ifm
     - beat, descriptor and flush, taper writes, bank settings, chirp status, output buffer
     - 1,837 (``adc_ifm_valid``)
     - 11
     - 077b493, 19af5e9, 81a85ed
   * - ctg_rfft
     - beat with its valid and the flush, chirp status, bank settings, window table port
     - 4,836 (``ifm_rfft_valid``)
     - 12
     - 57b59a0, 9d54c4e
   * - ctg_bfp
     - record output buffer, chirp statuses, encoder input stage
     - 1,588 (``bfp_out_record_ready``)
     - 7
     - bb61f9b, 1ecac82
   * - ctg_out
     - stream port, packer status, record bank, discard level
     - 1,729 (``m_axis_tready``)
     - 20
     - 0e720be
   * - ctg_seq
     - table requests once per owner, frame event, AXI4-Lite W, stamp decision, frame done
     - 106 (``tmg_seq_event``)
     - 2
     - 65b062e, 47a5454, 3f7f309
   * - ctg_cube
     - abort levels, buffer settings, chirp status, intake buffers, AXI4 R and B, AR, AW and W buffers
     - 2,054 (``seq_be_abort``)
     - 21 (``m_axi_wready``)
     - bcb0366, b330a62, 36992fa
   * - ctg_dfft
     - abort and settings per part, start copies, read beat, output buffers, request, window table port
     - 8,123 (``seq_be_abort``)
     - 20 (``dfft_cube_rd_req_ready``)
     - 106f8f6, d8ed2bb, b330a62, 36e2f85
   * - ctg_cfar
     - table 3 access, start, abort, cell port, list read
     - 1,770 (``seq_be_abort``)
     - 5
     - 431f47d, 2b6dc07, ee0cc72
   * - ctg_aoa
     - table access in two copy stages, abort, read beat, start and setting copies, angle-field read, request buffer
     - 14,664 (``seq_be_abort``)
     - 24
     - 2ea5ed0, c62befc, 8bbbbb4, e41fd04, d786d61
   * - ctg_out_list
     - AOA ENABLE copies, write buffer, list entry and angle fields, start, abort, burst length
     - 2,476 (``out_cube_list_w_ready``)
     - 36 (AOA ENABLE of ``seq_be_cfg``, ebe62b1)
     - ebe62b1, 4ff1190, ae0d92a

Several changes add a cycle at a unit boundary, such as a chirp through ctg_adc, ctg_ifm and ctg_rfft, the frame fields of ctg_seq, the CFAR start and the read beats of the back-end clients. The unit notes give each figure. The settings registered in copies rely on the settings holding from the back end's start, and a start must not meet the registered abort, which the checkers of ctg_dfft, ctg_cfar, ctg_aoa and ctg_cube assert.

The valid and ready of a two-entry ``ctg_skid_buffer`` reach its state, which the buffer keeps once per group of data bits. With groups of 48 bits the ports at the wide buffers reached 33 to 48 pins. Since 3a8e059 the group width is a parameter, and the wide buffers take wider groups.

.. list-table:: Ports at wide skid buffers
   :header-rows: 1

   * - Unit and input
     - Reach with 48-bit groups
     - Reach now
     - Counted on
   * - ctg_ifm ``ifm_rfft_ready``
     - 39
     - 30 (72-bit groups, 574d9cb)
     - 04e819e
   * - ctg_rfft ``rfft_bfp_ready``
     - 33
     - 24 (72-bit groups, 574d9cb)
     - 04e819e
   * - ctg_bfp ``bfp_out_record_ready``
     - 37
     - 25 (72-bit groups, 574d9cb)
     - 04e819e
   * - ctg_cube ``bfp_cube_record_valid``
     - 36
     - 27 (64-bit groups, e43d619)
     - 04e819e
   * - ctg_cube ``dfft_cube_wb_valid``
     - 48
     - 28 (80-bit groups, e43d619)
     - 04e819e
   * - ctg_dfft ``dfft_cube_wb_ready``
     - 37
     - 2 (the record buffer pops a cycle after each transfer, 6ca84a6)
     - 04e819e

We counted every unit again on commit 04e819e (``make loads``, ctg_seq with FULL 1). No input of any unit reaches more than 32 flop or macro pins in the same cycle. The largest are ``ifm_rfft_ready`` (30), the CFAR settings of ``seq_be_cfg`` in ctg_cfar (29), ``dfft_cube_wb_valid`` (28), ``bfp_cube_record_valid`` (27) and ``bfp_out_record_ready`` (25).

Reduced sizes for layout
------------------------

A unit past about 40,000 cells runs through layout at a reduced size, set by top parameters whose defaults are the shipped size, so that every submodule and the paths between them are placed and routed. Only the defaults are simulated in the CI set, apart from the reduced ctg_aoa cases of its unit suite. The table gives ``make synth-unit SYNTH_UNIT=... SYNTH_PARAMS=...`` before placement at WC (setup) and BC (hold). No run has a failing endpoint.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Area (um\ :sup:`2`)
     - Worst setup, core_clk (ps)
     - Worst hold, BC (ps)
     - Commit
   * - ctg_adc
     - LANES 1
     - 26,763
     - 3,597
     - +1,662 (adc_clk +13,883)
     - +30.8
     - d97fe04
   * - ctg_ifm
     - LANES 2
     - 39,373
     - 5,427
     - +742
     - +33.5
     - 19af5e9
   * - ctg_cfar
     - REACH 2
     - 39,265
     - 13,360
     - +283
     - +1.3
     - ee0cc72
   * - ctg_cube
     - CHANNEL_DEPTH 1, TAG_DEPTH 8, BUFFER_DEPTH 64
     - 37,721
     - 7,843
     - +1,091
     - +1.3
     - 36e2f85
   * - ctg_seq (FULL 1)
     - PROFILE_BLOCKS 2, SLOT_BLOCKS 2, OFFSET_WORDS 2
     - 32,293
     - 4,658
     - +1,431
     - +30.8
     - 27da188
   * - ctg_aoa
     - MACS 2, MANTISSA_QUEUE_DEPTH 2
     - 70,708
     - 25,410
     - +1,029
     - +5.4
     - 8f6c0b4
   * - ctg_rfft
     - LANES 2, LOG2_N_MAX 4
     - 90,526
     - 12,877
     - +1,136
     - +30.8
     - e50b864
   * - ctg_dfft
     - CORE_LOG2_MAX 4, WB_QUEUE_DEPTH 4, NCI_QUEUE_DEPTH 5
     - 147,106
     - 108,912
     - +965
     - +1.8
     - 36e2f85

Three units stay above 40,000 cells at their smallest size. ctg_aoa at MACS 2 still has 19 multipliers (the correction, two MACs, two squares and the phase step), and going lower would change the datapath rather than its size. ctg_rfft keeps the FFT core's rotator with eight 18 x 18 multipliers at every size (36,450 cells for the core alone at 16 points), and below the macro threshold every buffer becomes flops. The lanes, the ring and the staging of ctg_dfft follow the record format. These units therefore run through layout part by part. Every part synthesized alone has positive slack.

.. list-table:: Parts of ctg_dfft synthesized alone (commit 36e2f85)
   :header-rows: 1

   * - Part
     - Parameters
     - Cells
   * - ctg_dfft_writeback
     - QUEUE_DEPTH 4
     - 38,876
   * - ctg_fft_core
     - LOG2_MIN 4, LOG2_MAX 4
     - 36,450
   * - ctg_window_table
     - 256 x 16
     - 30,831
   * - ctg_dfft_ring
     - 
     - 13,369
   * - ctg_dfft_nci
     - QUEUE_DEPTH 5
     - 12,044
   * - ctg_dfft_feed
     - 
     - 9,599
   * - ctg_dfft_fetch
     - 
     - 4,778
   * - ctg_dfft_scale
     - 
     - 3,566

The parts of ctg_aoa were synthesized with the parameters that ctg_aoa passes down at MACS 2 and MANTISSA_QUEUE_DEPTH 2, with NUM_CORES=2. Every part is below 40,000 cells.

.. list-table:: Parts of ctg_aoa at MACS 2 and MANTISSA_QUEUE_DEPTH 2 (commit 8f6c0b4)
   :header-rows: 1

   * - Part
     - Parameters
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Setup WC (ps)
     - Between flops, WC (ps)
     - Hold BC (ps)
   * - ctg_aoa_beam
     - MACS 2
     - 36,366
     - 13,063
     - 24 fakeram7_256x32
     - +476.3
     - +1,047.8
     - +30.8
   * - ctg_aoa_correct
     - RECEIVERS 1
     - 23,992
     - 3,035
     - 0
     - +844.8
     - +1,098.1
     - +30.8
   * - ctg_aoa_fetch
     - QUEUE_DEPTH 2, MANTISSA_W 16
     - 7,922
     - 1,111
     - 0
     - +795.5
     - +1,856.6
     - +38.3
   * - ctg_aoa_peak
     - 
     - 2,261
     - 1,438
     - 4 fakeregfile_128x64
     - +1,249.4
     - +1,976.5
     - +19.4
   * - ``ctg_ram_1r1w``, the result RAM
     - WIDTH 176, DEPTH 1024, READ_LATENCY 1
     - 1,170
     - 6,752
     - 24 fakeregfile_128x64
     - +1,514.5
     - +2,407.0
     - +68.8
   * - ctg_aoa_table
     - MACS 2
     - 399
     - 121
     - 0
     - +1,692.9
     - +2,410.7
     - +30.8

The setup column is the report's worst slack with the port budgets. In the beamformer, the correction and the fetch it is a path from an input port through the part to an output port, which carries both budgets (60% of the period), although in ctg_aoa the grid counts and the settings come from flops. The column between flops is the worst path from a flop's clock to a flop's data pin in the same netlists. In the whole unit the worst path is between flops, a z word into a beamformer product (+1,029.0 ps). The parts add up to 72,110 cells against 70,708 for the unit in one run, because logic is not shared across the part boundaries. The phase control and the start, abort and setting copies stay in ctg_aoa itself and were not synthesized alone.

Units after placement
---------------------

``make place`` takes a unit through placement, repair_design, detailed placement and the flow's repair_timing. The runs below used one core each, on trees older than commit f91face, and did not record their commits (``syn/reports/place_*.txt``). The slack is the worst setup slack at WC with placement parasitics and ideal clocks.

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

The crossings are core_clk to adc_clk and adc_clk to core_clk against their one-period bound. Hold passes at both corners in every placed unit. The worst unit paths start or end at ports and meet their budgets, for example ``bfp_out_record_ready`` to ``rfft_bfp_bin_ready`` through ctg_bfp. Between registers the worst are the chirp-end registers into the frame counters in ctg_seq, the exponent into the mantissa rounding in ctg_bfp and the read pointer into the output register of the descriptor FIFO in ctg_tmg. In the halfband filter the worst is a pre-added pair into a partial sum, about 1.7 ns of the 20 ns ADC period.

ctg_adc, ctg_ifm and ctg_rfft were not placed whole. The run of ctg_adc was stopped early in global placement, and those of ctg_ifm and ctg_rfft (commit b871c9b) in macro placement, because global placement could not finish in the time. These units now have reduced sizes for layout, which have not been placed.

Units after routing
-------------------

``make pnr`` takes a unit through the whole flow and times it with the OpenRCX parasitics and the propagated clock tree at WC and BC, with recovery and removal checked at every clear pin from the reset ports. DRC and LVS sign-off were not run for any unit. Every unit below has no routing violation and no antenna violation, and no failing setup, hold, recovery or removal endpoint at either corner. Each report is ``syn/reports/pnr_UNIT.txt``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells, placed instances, area (um\ :sup:`2`)
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - Recovery WC, BC (ps)
     - Removal WC, BC (ps)
     - Run
   * - ctg_bfp
     - 351e5fd
     - 16,443, 43,376, 2,300
     - +1,115.2, +1,501.6
     - +85.7, +38.8
     - +1,653.5, +1,751.2
     - +123.5, +122.1
     - 2,297 s with two cores beside other work
   * - ctg_out_list
     - 351e5fd
     - 15,077, 43,095, 2,531
     - +1,029.6, +1,459.3
     - +81.9, +37.6
     - +1,410.6, +1,628.8
     - +118.3, +124.3
     - 2,666 s with two cores beside other work
   * - ctg_tmg
     - cf7b66f
     - 24,593, 73,514, 4,247
     - +821.7, +929.3
     - +50.9, +20.7
     - +1,349.4, +1,615.2
     - +108.6, +115.1
     - 3,032 s with four cores beside other work. The figures take the worse of core_clk and adc_clk. adc_clk setup +13,657.5 ps at WC, crossings +1,252.7 ps or more
   * - ctg_aoa_fetch (QUEUE_DEPTH 2, MANTISSA_W 16)
     - 351e5fd
     - 8,023, 21,279, 1,189
     - +705.2, +883.0
     - +87.5, +38.8
     - +1,380.7, +1,595.4
     - +122.7, +123.1
     - 897 s, a part of ctg_aoa at the unit's smallest size
   * - ctg_aoa_peak
     - 351e5fd
     - 2,261, 10,323, 1,523
     - +982.9, +1,445.4
     - +35.8, +17.7
     - +1,755.9, +1,800.7
     - +165.0, +135.3
     - 491 s, four fakeregfile_128x64 macros with hold +17.7 ps at BC at their inputs
   * - ctg_aoa_table (MACS 2)
     - 351e5fd
     - 399, 1,915, 150
     - +1,656.6, +1,745.6
     - +59.5, +27.3
     - +1,637.7, +1,746.8
     - +140.0, +131.0
     - 261 s
   * - ctg_dfft_nci (QUEUE_DEPTH 5)
     - 351e5fd
     - 12,044, 42,598, 5,117
     - +235.5, +1,085.2
     - +48.3, +13.4
     - +1,608.3, +1,711.0
     - +141.2, +130.2
     - 1,691 s, a part of ctg_dfft with register-file macros, hold +13.4 ps at BC at their inputs
   * - ctg_dfft_scale
     - 351e5fd
     - 3,566, 9,365, 466
     - +936.3, +1,415.0
     - +87.2, +39.2
     - +1,643.5, +1,746.3
     - +127.3, +126.7
     - 1,321 s

The RTL of ctg_bfp, ctg_out_list and the ctg_aoa and ctg_dfft parts is the same on 351e5fd as on the current tree, and their runs differ from those of ctg_tmg only in the reset port budget below, which changes nothing for a unit with the core clock alone. The ctg_aoa parts ran at the sizes that ctg_aoa passes down at MACS 2 and MANTISSA_QUEUE_DEPTH 2, and the ctg_dfft parts at the sizes of their synthesis table above. A layout of ctg_dfft_ring was started earlier and stopped in global placement, unfinished, so it has no result. The correction and the beamformer parts of ctg_aoa (23,992 and 36,366 cells) were not laid out.

ctg_tmg was laid out twice on this tree. The first run, on 351e5fd, gave the ADC reset port an outside delay of 30% of the ADC period (6 ns). That port also clears the read side of the descriptor FIFO in the core domain, where the crossing bound is one core period, so 70 endpoints failed by up to 3,757 ps on the port budget alone (about 360 ps of the path lay inside the unit). Since cf7b66f both reset ports of a unit run take 30% of the core period, and the second run closed with the figures above. ctg_out has no routed result (see Clock tree and hold repair and Port delays).

Clock tree and hold repair
~~~~~~~~~~~~~~~~~~~~~~~~~~

The register-file macros have one Liberty view for both corners, and it requires 50 ps of hold on every input pin against the macro clock. A DFFHQNx1 at BC takes 48 ps from clock to output, so a macro input driven straight from a flop misses hold by 2 ps even with ideal clocks. Any skew that makes a macro's clock later than that of the launching flop adds to the miss, and a BUFx2 at BC adds about 18 ps of delay.

The first ``make pnr PNR_UNIT=ctg_out`` (commit d6bd583) ran with the flow's defaults, and clock tree synthesis built one tree for the registers (3,068 sinks) and another for the macros. After the tree was built, 1,552 endpoints missed hold, the worst by 82 ps at the write-data pins of the packet buffer's fakeregfile_128x64 macros. Repair stopped at its buffer limit (RSZ-0060) after 4,416 hold buffers, and the logs were not kept. Every layout since runs with these settings:

* ``CTS_ARGS`` adds ``-no_insertion_delay`` to the flow's ``-sink_clustering_enable -repair_clock_nets``, which turns off the delay buffers that the flow adds to bring a separate macro tree to the average register latency.
* ``HOLD_SLACK_MARGIN`` is 10 ps, so repair after clock tree synthesis and after global routing leaves room for the extracted parasitics.
* ``syn/run.sh`` skips the flow's repair after clock tree synthesis, which stops at 20% of the instances in buffers, and repairs in the flow's post-CTS hook with ``-max_buffer_percent 40`` before it legalizes the placement again.

No clock period, latency or exception was changed. The flow version on this machine has no buffer count setting other than ``-max_buffer_percent``.

The second attempt (commit 6e1a1e0) got through clock tree synthesis and its hold repair (2,219 endpoints, worst -258.5 ps, closed to the margin with 4,547 buffers), global routing and the repair after it (516 endpoints, one left at -8.4 ps). It was in detailed routing, with 10,351 violations after the first iteration, when its machine was shut down, so it has no result and its logs were lost.

Port delays
~~~~~~~~~~~

The third attempt (commit 8f6c0b4) failed in clock tree synthesis with 1,383 hold endpoints. Every input missed hold, by up to 478 ps, because its minimum delay of 130 ps (5% of the period) was taken from the clock port while the capturing flops saw about 425 ps of clock insertion delay. Hold repair inserted 6,536 buffers, and detailed placement then failed to place 241 instances (DPL-0036). No SoC with a balanced clock tree sees this, because its own flops sit on the same tree.

Since commit 210f029 ``syn/constraint.sdc`` takes every input and output delay from the clock pin of one register of the unit (``-reference_pin``, through the procedures ``ctg_reference_pin`` and ``ctg_port_delays``). The reference is a rising-edge flop and never a macro (commit f479375), because the macro clock pins sit at a different depth of the tree and the flops in front of the packet buffer of ctg_out take the falling edge. After clock tree synthesis the SoC's launching and capturing flops then see the insertion delay as the unit's flops do. Before it the register's clock is ideal, and the delays equal those from the clock port, so the figures before clock tree synthesis in this note stand.

We timed the placement of the third attempt after clock tree synthesis with the port delays taken this way. No input then missed hold. The worst hold slack was -179 ps at 630 endpoints, all from registers to the write data of the packet buffer's fakeregfile_128x64 macros. At BC the macro clock pins are reached about 465 ps after the clock root and the register clock pins about 225 ps after it, a skew of 241 ps with ``-no_insertion_delay``. Without that option the worst was -133 ps at 881 endpoints, and ``-balance_levels`` changed nothing. With ``-no_insertion_delay`` the macros therefore sit about 240 ps later on the tree than the registers. Since commit df08890 the packet buffer's write port is registered on the falling edge of ``core_clk``, in 140 flops, so the macros still write at the same rising edge and no port cycle moves, but their write pins get half a period of hold margin against the late macro clock. No layout of ctg_out has run on it.

Clock crossings
---------------

A level that enters the other clock domain through a two-flop synchronizer must be launched by a flop of its own domain, with no logic between that flop and the first synchronizer flop. Logic there can glitch, and the synchronizer can catch the glitch as a change that never happened. A reset port or the output of a reset synchronizer counts as a flop here, and a gray-coded pointer must come from a flop as a whole. Values that cross without a synchronizer are held steady from before their pulse or toggle until after they are loaded, so they may come through logic, and they are listed for completeness.

Every crossing in the RTL meets the rule. Both ``ctg_fifo_async`` instances (``u_beat_fifo`` in ctg_adc and ``u_desc_fifo`` in ctg_tmg) have the same crossings, which are listed once in the first seven rows. The reset synchronizers are ``u_adc_rst_sync`` and ``u_core_rst_sync`` in ctg_rsp_front.

.. list-table::
   :header-rows: 1

   * - Source
     - Destination
     - Launching flop
     - Verdict
   * - FIFO write pointer, ADC to core
     - ``u_rd_wr_gray_sync``
     - ``wr_gray_q``
     - flop, gray
   * - FIFO write-side gate state, ADC to core
     - ``u_rd_gate.u_state_sync``
     - ``u_wr_gate.state_q``
     - flop, gray states
   * - ``adc_rst_n`` at the FIFO read-side gate
     - ``u_rd_gate.u_foreign_rst_sync``
     - ``u_adc_rst_sync``
     - reset synchronizer
   * - FIFO read pointer, core to ADC
     - ``u_wr_rd_gray_sync``
     - ``rd_gray_q``
     - flop, gray
   * - FIFO read-side gate state, core to ADC
     - ``u_wr_gate.u_state_sync``
     - ``u_rd_gate.state_q``
     - flop, gray states
   * - ``core_rst_n`` at the FIFO write-side gate
     - ``u_wr_gate.u_foreign_rst_sync``
     - ``u_core_rst_sync``
     - reset synchronizer
   * - FIFO words, ADC to core
     - read output register ``rd_out_data_q``
     - ``storage_q``
     - held, a word is read only once its pointer has crossed
   * - FIFO_OVERFLOW event of ctg_adc
     - ``u_adc.u_overflow_sync``
     - ``src_toggle_q``
     - flop
   * - ``core_rst_n`` at ctg_adc
     - ``u_adc.u_core_up_sync``
     - ``u_core_rst_sync``
     - reset synchronizer
   * - ``adc_rst_n`` at ctg_seq
     - ``u_seq.u_adc_rst_sync``
     - ``u_adc_rst_sync``
     - reset synchronizer
   * - ``core_rst_n`` at the timing receiver
     - ``u_tmg.u_receiver.u_core_rst_sync``
     - ``u_core_rst_sync``
     - reset synchronizer
   * - ``seq_tmg_run``
     - ``u_tmg.u_receiver.u_control_sync``
     - ``u_seq.u_abort.run_q``
     - flop
   * - ``seq_tmg_abort_toggle``
     - ``u_tmg.u_receiver.u_control_sync``
     - ``u_seq.u_abort.toggle_q``
     - flop
   * - ``seq_tmg_apply_toggle``
     - ``u_tmg.u_receiver.u_control_sync``
     - ``u_seq.u_commit.toggle_q``
     - flop
   * - RUN clear toggle
     - ``u_tmg.u_receiver.u_control_sync``
     - ``u_tmg.run_clear_toggle_q``
     - flop
   * - descriptor read count, core to ADC
     - ``u_tmg.u_read_count_sync``
     - ``u_tmg.read_gray_q``
     - flop, gray
   * - ``seq_tmg_bank``, core to ADC
     - ``u_tmg.u_receiver.pending_q``
     - ``u_seq.u_shadow.bank_q``, selected by ``u_seq.u_commit.bank_q``
     - held from the apply toggle until the adoption or the cancel
   * - engine events, adoption and abort done, ADC to core
     - ``u_tmg.u_report.g_pulse[*].u_pulse_sync``
     - ``src_toggle_q``
     - flop
   * - running level
     - ``u_tmg.u_report.u_level_sync``
     - ``u_tmg.u_sequencer.running_q``
     - flop
   * - configured level
     - ``u_tmg.u_report.u_level_sync``
     - ``u_tmg.u_sequencer.configured_q``
     - flop
   * - frame report and engine generation, ADC to core
     - ``u_tmg.u_report`` registers loaded at their pulse
     - ``u_tmg.u_sequencer.report_*_q`` and ``working_q``
     - held from one ADC cycle before the pulse until the next

The OR of both resets (``rst_both_n``) in the FIFOs, the toggle synchronizers and the timing receiver drives only the clear pins of the crossing flops, never a synchronizer input. Each ``ctg_cross_gate`` also samples its own domain's reset through two flops, which is no crossing.

Gate-level checks
-----------------

``make gate`` runs two simulations of a synthesized netlist outside CI. It takes ``1_2_yosys.v`` of the head build from ``make synth``, or the file that ``GATE_NETLIST`` names, and the top in the netlist (``ctg_rsp_head`` or ``ctg_rsp_full``) selects the case and the control outputs. The target fails when either check fails, when the netlist is missing or holds neither top, when a tool is missing, or when a full-build step would need more memory than the machine has free.

* The C++ harness runs one short frame with the netlist in place of the RTL and compares it with the model as the RTL runs do. Verilator reads no UDP table, so Yosys gives every ASAP7 cell the function of its WC Liberty view and flattens the cells into the netlist, and the RAM macros take their models from ``syn/models``. The bound checkers are left out, because they bind to RTL modules.
* Icarus Verilog runs the same netlist from X with the platform's Verilog cell models and the macro models. Both resets are asserted from time zero, the ADC reset is released after eight ADC cycles and the core reset 53 ns later, with every input at a known value, every ready input high and no response offered. For 4,096 core cycles after the release, every control output in the table below must be 0 or 1 at each falling edge of ``core_clk``. Unknown bits of data and address outputs are reported but do not fail the check.

.. list-table::
   :header-rows: 1

   * - Build
     - Harness case
     - Control outputs of the X check
   * - head
     - ``gate_stream_short``: one frame of ``stream_random_scenes`` cut to one slot, 16 chirps at N = 128 and D = 1, with dither, DC removal, interference mitigation, the Hann window and a random bin range. The MMIC schedule, the stream's packets and the frame report must equal the model.
     - ``mmic_ramp_start``, ``mmic_tx_enable``, ``mmic_tx_phase``, ``mmic_adc_window``, ``sync_out``, the ready, valid and response outputs of the AXI4-Lite port, ``irq``, ``m_axis_tvalid`` (14 in all)
   * - full
     - ``gate_full_short``: one frame of one slot, 16 chirps at N = 128 and D = 1 with the same front-end settings and a random window of 64 bins, through the Doppler transform, both CFAR arms and angle estimation on a random grid of up to 16 x 4 vectors with random tables, and a list depth from 1 to 64. The memory has a read latency of 58 core cycles and is ready in 80% of cycles. The MMIC schedule, every write-back byte, the detection list and its registers, the frame report and ERR_STATUS must equal the model, the memory order of the back end must hold, and ``irq`` must follow IRQ_STATUS.DETECTIONS.
     - the same common outputs and ``irq``, with ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid`` and ``m_axi_rready`` (18 in all)

The full case does not compare the RD map at the CFAR input, because its monitor binds into ``ctg_cfar``, and it runs no float check. Both simulations have zero delays and no clock tree, so no path delay or timing check is simulated. ``dv/gate/run.sh --rtl head|full DIR`` builds the same case into the RTL harness with the bound checkers, which gives the reference for a netlist run. ``gate_full_short`` passes on the RTL for seeds 1 to 12 (commit db2812b), and seed 1 of both cases again on commit a9c213f (63,599 and 44,129 core cycles).

Head netlist
~~~~~~~~~~~~

``make gate`` last passed on the head netlist of commit 429f7cf (863,561 cells with 338 macros), from a clone of that commit, in 3,801 s on the shared machine beside CI and a layout. It passed before on the netlist of commit 04e819e in 2,980 s with two build jobs, and on the netlist of commit a639d21 in 4,460 s with three build jobs, from a clone with the gate-level files of commit 3c6c0e7. The peak memory of a step is that of its largest process.

.. list-table::
   :header-rows: 1

   * - Step
     - 429f7cf, wall time (s)
     - 429f7cf, peak memory (MiB)
     - 04e819e, wall time (s)
     - 04e819e, peak memory (MiB)
   * - Yosys flattening with the cells' Liberty functions
     - 282
     - 10,037
     - 287
     - 10,058
   * - model library
     - 12
     - 146
     - 12
     - 146
   * - Verilator translation
     - 759
     - 12,683
     - 734
     - 12,685
   * - C++ build of the harness
     - 1,339
     - 901
     - 1,521
     - 833
   * - harness run of ``gate_stream_short``
     - 36
     - 57
     - 25
     - 57
   * - Icarus compile
     - 154
     - 9,737
     - 191
     - 9,756
   * - Icarus run, 4,096 cycles after reset
     - 2,594
     - 3,592
     - 1,755
     - 3,598

In each run ``gate_stream_short`` (seed 1) ran 44,129 core cycles, the same as the RTL run of the case. Each of the four MMIC outputs had 32 edges and ``sync_out`` two, with no deviation, and all 16 chirps and 32 packets equal the model. In the Icarus run all 14 control outputs were known in each of the 4,096 cycles after reset. At the end ``m_axis_tdata`` was still unknown in all 128 bits with ``m_axis_tvalid`` low, because no chirp had been written. The Icarus run covers reset and an idle device only, with no register access and no frame, and the harness run uses the cells' Liberty functions rather than their Verilog models.

Memory of the full netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~

The full netlist was not simulated, because it does not fit the machine (24,104 MiB, shared with a layout and other builds at all times). We estimate each step's peak memory from the head run of a639d21, scaled by the number of cells, here for the netlist of commit 7f5c1ca (1,951,950 cells, 2.30 times the head netlist).

.. list-table::
   :header-rows: 1

   * - Step
     - Head netlist, measured (MiB)
     - Per million cells (MiB)
     - Full netlist, estimated (MiB)
     - Full netlist, estimated wall time (s)
   * - Yosys flattening
     - 9,924
     - 11,683
     - 22,804
     - 860
   * - Verilator translation
     - 12,620
     - 14,857
     - 29,000
     - 2,060
   * - C++ build, one job
     - 947
     - 1,115
     - 2,174
     - 3,030
   * - Icarus compile
     - 9,574
     - 11,271
     - 22,000
     - 300
   * - Icarus run, 4,096 cycles
     - 3,542
     - 4,170
     - 8,137
     - 3,840

``run.sh`` computes the same estimates from the netlist it is given and, for the full top, refuses every step whose estimate is above MemAvailable, before any step runs and again at the start of each step. On the netlist of commit 7f5c1ca it refused the flattening, the Verilator translation and the Icarus compile (MemAvailable 15,683 MiB). The netlist of commit 89e4be2 (1,981,184 cells) would need about the same.

What was not run
----------------

* The full build was last synthesized on 89e4be2, and the later changes named above were checked in it by unit synthesis and load counts only.
* ctg_tmg, ctg_bfp, ctg_out_list, three parts of ctg_aoa and two of ctg_dfft are routed (Units after routing). ctg_out has no layout result, none with the falling-edge write port of df08890. No whole build is laid out, so the reset trees of a build are timed only in the unit layouts.
* ctg_adc, ctg_ifm and ctg_rfft were not placed whole, and no unit at its reduced size has been placed or routed.
* DRC and LVS were run for no unit.
* The full netlist was not simulated, and the head netlists of a639d21, 04e819e and 429f7cf were simulated at seed 1 only.
