Synthesis and timing
====================

We synthesize with the OpenROAD flow scripts on ASAP7 at the WC corner, with ``core_clk`` at 2,604 ps (384 MHz) and ``adc_clk`` at 20,000 ps (50 MHz). One configuration (``syn/config.mk``) and one SDC (``syn/constraint.sdc``) serve the builds and every unit run on its own. Yosys reads the sources through slang, RAMs above 4,096 bits go to the fakeram and fakeregfile macros through the RAM wrappers, and ABC maps all logic against the core period, including the ADC-domain logic.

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

Clock tree synthesis and routing are run only by ``make pnr``, and DRC and LVS sign-off by no target. A unit run gives its ports the budgets of the SoC boundary (30% of the period on each side), so its reports also give the worst slack between registers.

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

The head build was synthesized again on commit a639d21, the tree with every unit's timing changes of the full build (``make synth``, 2,634 s with six cores, ``syn/reports/synth_head.txt``): 849,421 cells, 206,119 um\ :sup:`2` and 338 macros, with ctg_adc at 377,606 cells, ctg_rfft 262,728, ctg_ifm 114,675, ctg_seq 40,631, ctg_tmg 23,350, ctg_out 15,834 and ctg_bfp 14,585. adc_clk keeps +12,014 ps, core_clk to adc_clk +2,415 ps and adc_clk to core_clk +2,319 ps. core_clk fails at 962 endpoints only, all from ``rd_out_valid_copy_q`` of the beat FIFO in ctg_adc through ctg_ifm's admission to the output register of the descriptor FIFO in ctg_tmg, worst -6,803 ps, with no net of fanout over 32 on the path. ctg_ifm now registers its beat, descriptor and flush inputs (commit 077b493), so that path ends in ctg_ifm, but the head build was not synthesized after the change. Hold misses by 2.0 ps at BC on core_clk as before.

Full build
----------

``make synth SYNTH_BUILD=full`` ran four times. The first run (commit aa695f8) was stopped by the kernel's out-of-memory killer after 63 minutes, in technology mapping of ctg_adc, when other jobs on the same 23 GiB machine took the rest of the memory. The second run, on commit 5871d11, finished in 8,209 s on a shared machine. That tree has the CFAR change below but predates the other timing changes.

A third run, on commit 7f5c1ca, took 11,630 s of synthesis and 3 h 22 min in all with a peak of 7.6 GB, on a machine shared with the test runs of the abort and proof changes (``syn/reports/synth_full.txt``). That tree has the registered table writes and the registered inputs of ctg_ifm, but not the abort, handshake and setting registers of the section below. It has 1,951,950 cells, 609,526 um\ :sup:`2` and 1,190 macros. adc_clk keeps +11,885 ps, core_clk to adc_clk +2,415 ps and adc_clk to core_clk +2,314 ps. The table-write paths of ctg_seq_table no longer appear. core_clk fails at 980 endpoints only, worst -13,590 ps, all on two nets that enable the read registers of the crossing FIFOs: 151 endpoints from ``desc_valid_q`` of ctg_ifm through the read advance of the descriptor FIFO in ctg_tmg, and 829 from ctg_ifm_blank through the read advance of the beat FIFO. Each path has five cells, and one NAND2x1 in it has an output slew of 120 ns, because that one gate drives the enables of every read-register bit across the FIFO's hierarchy and nothing buffers it before placement (the fanout column counts one hierarchical segment only). The fix is to bring the ready into each FIFO's read side in registered copies per group of read-register bits, as the output valid already is. It is not made on this tree. Hold misses by 2.0 ps at BC on core_clk, as in the head build.

A fourth run, on commit 89e4be2, took 10,858 s of synthesis and 3 h 8 min in all with a peak of 7.7 GB, on eight cores shared with the unit work and CI runs of the next commits (``syn/reports/synth_full.txt``). That tree has every input register of the sections below up to Registered inputs of every unit, including the crossing FIFO's read side (ac1c780) and the first skid buffer copies (103aeea), but not the inputs registered last, the skid buffer state per 48 bits or the registered cube port. It has 1,981,184 cells, 614,621 um\ :sup:`2` and 1,190 macros.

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

core_clk fails at 17 endpoints only, against 980 at 7f5c1ca and 26,823 at 5871d11, and all 17 are the output-valid copies of the beat FIFO's read side in ctg_adc (``rd_out_valid_copy_q``, one per 32-bit group). The path starts at the blanking state of ctg_ifm (``u_blank.tail_count_q``), forms ``adc_ifm_ready`` through eight gates and two buffers in ctg_ifm, and ends through two gates of the FIFO. The logic takes about 600 ps. The rest is the slew of the ready net as it crosses into ctg_adc, 13.3 ns at the first gate there, because nothing buffers a net across the kept units before placement, and of the one gate that drives all 17 copies (2.5 ns). The table-write, descriptor and read-advance paths of the earlier runs are gone. The fix is in ctg_ifm: its ready to the beat FIFO must come from a flop, which the FIFO's read rate of one word every two core cycles leaves room for. It is not made on this tree. The 8,933 paths from the unbuffered reset synchronizers are left out as before, and hold misses by 2.0 ps at BC on core_clk at the register-file macros, as in every netlist (see Clock tree and hold repair).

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

The table below is from the second run, on commit 5871d11.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
   * - ctg_aoa
     - 626,737
     - 220,128
     - 435
   * - ctg_adc
     - 388,888
     - 52,669
     - 0
   * - ctg_dfft
     - 283,400
     - 127,952
     - 320
   * - ctg_rfft
     - 256,016
     - 113,878
     - 282
   * - ctg_cfar
     - 157,538
     - 36,058
     - 57
   * - ctg_ifm
     - 115,906
     - 16,808
     - 24
   * - ctg_seq
     - 51,876
     - 7,638
     - 0
   * - ctg_cube
     - 45,061
     - 26,101
     - 72
   * - ctg_tmg
     - 23,683
     - 3,616
     - 0
   * - ctg_out_list
     - 14,600
     - 2,032
     - 0
   * - ctg_bfp
     - 14,200
     - 1,887
     - 0
   * - top level
     - 35
     - 4.1
     - 0
   * - total
     - 1,977,940
     - 608,771
     - 1,190

Timing of that netlist before placement: adc_clk +11,986 ps, core_clk to adc_clk +2,412 ps, adc_clk to core_clk +2,258 ps, hold +47.7 ps at WC and -2.0 ps at BC on core_clk (the ctg_ifm path below). core_clk fails by up to -13,892 ps at 26,823 endpoints, once the 11,305 paths from the unbuffered reset synchronizers are left out as before.

.. list-table:: Failing core_clk endpoints of the full build at 5871d11, by start and end module
   :header-rows: 1

   * - Start and end
     - Endpoints
     - Worst (ps)
     - State on the current tree
   * - ctg_seq_table to the table RAMs of ctg_aoa (steering and calibration), ctg_dfft and ctg_rfft (window), ctg_cfar (range weights), ctg_ifm (taper)
     - 23,760
     - -13,569
     - the window tables are fixed (writes registered per copy, f864599), and ctg_aoa and ctg_cfar register their writes in copies with one set of request registers per owner in ctg_seq_table (below). The taper of ctg_ifm is outside these changes. Not timed in the full build.
   * - ctg_fifo_async to ctg_fifo_async (descriptor FIFO valid through ctg_ifm's admission to the beat FIFO's output register)
     - 651
     - -13,892
     - changed (output register loaded per 32-bit group, 8c9d24d), not timed in the full build
   * - ctg_dfft_writeback and ctg_dfft_feed
     - 2,083
     - -3,502
     - fixed (c16f3a2)
   * - ctg_fifo_sync (the cube's write buffer)
     - 9
     - -565
     - fixed (61b0aa8)
   * - ctg_rfft_engine to ctg_rfft_buffer
     - 320
     - -142
     - fixed (be90dde)

The first two groups cross units, so the unit runs below cannot show them: a unit's input port is driven ideally there and only carries the 30% budget. In the whole build the table request registers of ctg_seq_table drive the write index and data of every table RAM of every unit, one flop per bit, and the descriptor FIFO's valid reaches the beat FIFO's 514 output flops through ctg_ifm's admission logic in the same cycle. The slew on those nets reaches tens of nanoseconds because nothing buffers them before placement. The fix is the one made for the window tables: each unit registers a table write in copies per RAM group before it reaches the RAMs, and ctg_seq_table keeps its request registers once per owner. It is now made for ctg_aoa and ctg_cfar (see Table writes and unit inputs below) and for the taper of ctg_ifm (commit 077b493, writes registered per group of four entries), and the full build was not synthesized again after the changes, so the whole-build figure on the current tree is not known. Note that the fanout the report gives for a path counts the loads of one hierarchical segment of a net, so across kept units it understates the load, and the count of failing endpoints "without a net of fanout over 32" includes these nets.

The figures of every unit synthesized alone with the full build's sources (``make synth-unit``, OpenSTA before placement at WC, ideal clocks, no wires, ports with the SoC budgets). The first column is the tree of the first attempt (aa695f8), which is also the tree on which the failing paths were found, and the second is the unit after its timing changes.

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
     - +1,552, 0 (the head build's -631 ps in the beat FIFO runs from ctg_ifm's ready, which a unit run sees as a port)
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

The units add up to 1,968,242 cells, 608,777 um\ :sup:`2` and 1,190 macros, within 0.5% of the whole build above. Hold before placement is positive at both corners in every unit but ctg_ifm, where one flop into a register-file macro's write-data pin misses by 2 ps at BC, as in the head build, and adc_clk and the crossings keep at least +2,328 ps in ctg_adc and ctg_tmg. A path that crosses a unit boundary is checked here only against the port budgets, 30% of the period on each side, with an ideal driver, which is why these runs show no failure where the whole build shows the two cross-unit groups above.

The failing paths had one cause in common: a flop that drove the address, write-mask or select pins of many RAM macros, usually because the RAM wrapper packed two narrow words into one macro row and drove both halves' write masks from the word bit of the address. They were removed in the RTL as follows.

* Common library (ctg_fifo_sync, the RAM wrappers): the synchronous FIFO and the register-file wrapper keep a copy of the read and write addresses per 32-bit group of data, the single-port wrapper picks its read bank with a registered one-hot select per output group, and the asynchronous FIFO loads its wide output register per 32-bit group from its own read-side copies, with the next-pointer availability compared ahead of the load. This removed the 7 failing endpoints of ctg_cube (the write buffer's addresses at fanout 75) and the beat FIFO paths of ctg_adc.
* ctg_ifm: the detection line takes its interference settings from registers loaded from the selected bank every cycle, so the bank multiplexer leaves the running-average loop.
* ctg_rfft: each lane pair of the chirp buffer registers its own read rows from the indices of the next cycle (fanout 8 macro pins each), and the window table registers its writes once per copy, so no table port input reaches the write masks.
* ctg_dfft: the corner-turn ring is built of 52-bit column RAMs with their own controls and write data, the write-back staging holds 64-bit words with no write mask and per-lane read rows. The Doppler phase is one cycle longer.
* ctg_cfar: each copy of the Doppler row buffer is one RAM per row with its own write address and enable.
* ctg_aoa: the power RAM rows hold two whole vectors and are written without a mask, and the correction's stage-1 words load every cycle instead of on the take.

Every copy is marked ``(* keep *)`` and was found in the netlists, because Yosys merges equal flops otherwise. The unit suites, the CI cases of both builds, ``make target3`` and ``make target4`` gave the same results after the changes, apart from the longer Doppler phase (see :doc:`units/dfft`).

Table writes and unit inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ctg_seq_table now keeps its request, direction, index and write data registers once per owning unit, so no request flop drives the table ports of two units. ctg_aoa registers every access twice in ctg_aoa_table, first in a copy per group of eight steering lanes, per group of eight calibration RAMs and for the phase steps, then in a copy per steering RAM and per calibration RAM. ctg_cfar registers an access to table 3 once, with the request, direction and index kept twice. Reads take the same stages as writes in both units, so the table rules of :doc:`interface` (Indirect table port) hold at the register port, and a read returns later (5 cycles in ctg_aoa, 3 for the phase step, 4 in ctg_cfar). The checkers compare every copy with the port and assert that an access never meets the datapath at a shared RAM port.

A unit run drives its inputs ideally, so it cannot show an input that loads many pins of the unit in the same cycle. We therefore counted the loads of every unit input in the full build's sources. Each unit was read by Yosys (read_slang with CTG_ASAP7_MACROS and the macro models as black boxes), then flattened, optimized, with memories mapped to flops, reduced in width and mapped to generic gates, and a script counted for each input bit the gate, flop and macro pins on its net inside the unit (direct loads) and the flops and macro pins it reaches through logic in the same cycle. The direct loads are what the driving flop in another unit carries in the whole build before placement. The tables give the largest bit of each port.

.. list-table:: Inputs of the changed units, before (a639d21) and after
   :header-rows: 1

   * - Unit and input
     - Direct loads before
     - Direct loads after
     - Same-cycle reach before
     - Same-cycle reach after
     - Change
   * - ctg_aoa ``seq_aoa_table_wdata``
     - 588
     - 7
     - 588
     - 7
     - two registered copy stages in ctg_aoa_table
   * - ctg_aoa ``seq_aoa_table_index``
     - 133
     - 7
     - 11,168
     - 12
     - as above
   * - ctg_aoa ``seq_aoa_table_write``
     - 50
     - 6
     - 7,651
     - 6
     - as above
   * - ctg_aoa ``seq_be_cfg`` (BEAM_SHIFT)
     - 88
     - 12
     - 3,405 (another field)
     - 3,405 (another field)
     - a registered copy of BEAM_SHIFT per part, I and Q
   * - ctg_aoa ``seq_aoa_start``
     - 36
     - 22
     - 3,429
     - 3,418
     - the result count clears while idle
   * - ctg_cfar ``seq_cfar_table_wdata``
     - 32
     - 1
     - 32
     - 1
     - access registered once, with two copies of request, direction and index
   * - ctg_cfar ``seq_cfar_table_index``, ``_req``, ``_write``
     - 6
     - 2
     - 529
     - 2
     - as above
   * - ctg_cfar ``seq_cfar_start``
     - 248
     - 37
     - 450
     - 180
     - frame settings and scan counters load while idle, the list clears a cycle after the start
   * - ctg_dfft ``seq_dfft_start``
     - 308
     - 15
     - 267
     - 11
     - a registered start copy per part, a cycle later
   * - ctg_dfft ``cube_dfft_rd_beat_valid``
     - 381
     - 37
     - 389
     - 45
     - beat registers load in every cycle
   * - ctg_out_list ``seq_be_cfg`` (AOA ENABLE)
     - 160
     - 5
     - 1,440
     - 36
     - a registered copy of ENABLE per 32-bit group of the angle fields

The registered copies of settings rely on the settings holding from the back end's start (``cfg_q`` of ctg_seq_backend loads only then), long before the angle phase and the list writer use them. ctg_cfar must find itself idle at a start, which its checker asserts. ctg_cfar synthesized alone after the change (commit 431f47d, ``make synth-unit SYNTH_UNIT=ctg_cfar``, 1,610 s on a shared machine) has 156,847 cells, 36,020 um\ :sup:`2` and 57 macros, worst setup slack +265 ps at WC with no failing endpoint, and hold +1.3 ps at BC, the same worst slack as before. ctg_aoa and ctg_dfft were not synthesized again.

Inputs of these units still above 32 were left as they were at that step. ``seq_be_abort`` and the handshakes that stall or drain a unit reach thousands of flops in the same cycle through two or fewer direct loads: ``seq_be_abort`` 11,593 flops in ctg_aoa, 7,837 in ctg_dfft and 1,739 in ctg_cfar, ``dfft_cube_wb_ready`` 7,083, ``out_cube_list_w_ready`` 2,440, ``cfar_out_rd_valid`` 2,130 in ctg_out_list, ``cube_aoa_rd_beat_valid`` 2,462, ``bfp_out_record_ready`` 1,587 and ``dfft_cfar_cell_valid`` 1,323. Registering them moves the cycle of a handshake or of the abort, which needs an output buffer or a registered abort with its own rules. Most of them are registered now (see Abort, handshakes and settings below). The LOG2_CHIRPS bits of ``seq_be_cfg`` drive 49 gates across the parts of ctg_dfft, ``out_aoa_rd_valid`` 53 (the read picks and tile enables of the result RAM) and ``dfft_cfar_cell`` 33.

.. list-table:: Inputs of the other units with more than 32 direct loads or a large same-cycle reach, on a639d21
   :header-rows: 1

   * - Unit and input
     - Direct loads
     - Same-cycle reach
     - Suggested change
   * - ctg_adc ``tmg_adc_cfg``
     - 1,088
     - 1,600
     - register a copy of the settings per lane group (adc_clk)
   * - ctg_adc ``tmg_adc_window``
     - 518
     - 1,609
     - register the window per lane group
   * - ctg_ifm ``seq_ifm_table_index``, ``_req``, ``_write``
     - 131
     - 272
     - register the taper write per copy, as in the window tables
   * - ctg_ifm ``cfg_bank0``, ``cfg_bank1``
     - 35
     - 256
     - copy per use
   * - ctg_ifm ``tmg_ifm_desc_valid``, ``adc_ifm_valid``
     - 4
     - 1,026 and 1,837
     - the descriptor admission group above
   * - ctg_seq ``tmg_seq_event``
     - 105
     - 105
     - register the event word once
   * - ctg_rfft ``ifm_rfft_chirp``
     - 32
     - 176
     - register the chirp descriptor once
   * - ctg_rfft ``ifm_rfft_valid``, ``ifm_rfft_beat``
     - 16
     - 2,683
     - an input register before the chirp buffer
   * - ctg_cube ``bfp_cube_chirp``
     - 16
     - 107
     - register the chirp record once
   * - ctg_cube ``seq_cube_buffer``
     - 3
     - 105
     - copy per use
   * - ctg_cube ``seq_fe_abort``, ``seq_fe_flush``, ``seq_be_abort``
     - 15 or fewer
     - 1,835 to 1,975
     - a registered abort
   * - ctg_tmg ``tmg_ifm_desc_ready``
     - 2
     - 150
     - a skid stage

The whole build was not synthesized again, so these counts are not timing results.

Abort, handshakes and settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The abort, the stall handshakes of the back end and the remaining wide settings are now registered inside the receiving unit. We counted the loads again with a Yosys script on each unit alone, with the same reading and mapping as above (flattened, memories mapped to flops, macros as black boxes). "Reach" counts the flops and macro pins that an input bit reaches through logic in the same cycle, and the tables give the largest bit of each port. The counts differ from the earlier table by a few loads where the script maps differently.

.. list-table:: Inputs changed for the abort, the handshakes and the settings
   :header-rows: 1

   * - Unit and input
     - Direct loads before
     - Direct loads after
     - Same-cycle reach before
     - Same-cycle reach after
     - Change
   * - ctg_cube ``seq_be_abort``
     - 15
     - 3
     - 2,054
     - 3
     - registered once per block it clears (write-back intake and issue, read path)
   * - ctg_cube ``seq_fe_flush``, ``seq_fe_abort``
     - 1
     - 1
     - 1,885
     - 3
     - their AND registered once per block (record intake, write buffer, burst issue)
   * - ctg_cube ``seq_cube_buffer``
     - 3
     - 3
     - 105
     - 3
     - sizes registered for each of the three index blocks, plane bases once
   * - ctg_cube ``bfp_cube_chirp_valid``, ``bfp_cube_chirp``
     - 1 and 16
     - 1
     - 260 and 111
     - 1
     - one-entry chirp slot
   * - ctg_dfft ``seq_be_abort``
     - 3
     - 5
     - 8,123
     - 5
     - registered for the phase control and each stopping part
   * - ctg_dfft ``dfft_cube_wb_ready``
     - 2
     - 1
     - 7,188
     - 6
     - two-entry record buffer
   * - ctg_dfft ``dfft_cfar_cell_ready``
     - 2
     - 1
     - 524
     - 6
     - two-entry cell buffer
   * - ctg_dfft ``seq_be_cfg`` (LOG2_CHIRPS)
     - 49
     - 6
     - 802
     - 6
     - a registered copy per part
   * - ctg_cfar ``seq_be_abort``
     - 20
     - 3
     - 1,770
     - 3
     - three registered copies
   * - ctg_cfar ``dfft_cfar_cell_valid``, ``dfft_cfar_cell``
     - 1 and 33
     - 1
     - 1,352 and 33
     - 1
     - cell registered at the port
   * - ctg_aoa ``seq_be_abort``
     - 3
     - 5
     - 14,664
     - 5
     - registered for the phase control and once per part
   * - ctg_aoa ``cube_aoa_rd_beat_valid``
     - 1
     - 1
     - 4,834
     - 1
     - beat and valid registered in the fetch
   * - ctg_aoa ``seq_aoa_start``, ENABLE of ``seq_be_cfg``, ``cfar_out_count``
     - 22, 6 and 2
     - 22, 6 and 2
     - 5,960, 5,946 and 5,942
     - 24, 10 and 6
     - a registered start copy for the fetch, the correction and the beamformer
   * - ctg_aoa ``seq_be_cfg`` (NUM_SLOTS, LOG2_CHIRPS)
     - 7 and 12
     - 3 and 2
     - 1,064 and 902
     - 3 and 2
     - a registered copy per part that uses them
   * - ctg_bfp ``bfp_out_record_ready``
     - 1
     - 1
     - 1,588
     - 6
     - two-entry record buffer

Every abort copy is a ``(* keep *)`` flop of its own, because Yosys merges equal flops otherwise, and the counts above were taken on the netlist with the copies in place. The units act on the registered abort a cycle after ``seq_be_abort`` rises and stop acting on it a cycle after it falls, ctg_cube included, so the units and the cube port still meet the abort in the same cycle. Their idle levels are formed from their own state, so ctg_seq_backend, which abandons a phase only after all units have been idle for three cycles in a row, sees no unit idle while work taken in the first cycle of the abort is still in flight. A start must not meet the registered abort. ctg_seq_backend starts a phase two cycles after the abort falls at the earliest, and the checkers of ctg_dfft, ctg_cfar and ctg_aoa assert it, as the checker of ctg_cube asserts that no request or write-back record is first offered in the cycle after the abort falls.

The two-entry output buffers of ctg_dfft (write-back records and map cells) and ctg_bfp (records) stall the producer only when the entry to be written is full, which the entry flags show a cycle ahead, so no record or cell is lost or sent twice and records still leave back to back. ctg_cfar registers each cell at its port and takes it into the scan a cycle later, which adds one cycle to CFAR. ctg_aoa registers each read beat before the receive state, which adds a cycle to the credit loop of the angle fetch, and its parts start a cycle after the phase control, as those of ctg_dfft already did. ctg_cube registers the chirp status in a one-entry slot, and the buffer settings once per block that uses them. The full-build latency cases were run before and after:

.. list-table:: Latency from the last ADC sample to the interrupt, before and after
   :header-rows: 1

   * - Case
     - Before (core cycles)
     - After (core cycles)
     - AOA_CYCLES before, after
     - Bound
   * - angle_target4_reduced
     - 100,308 (81.3 %)
     - 100,306 (81.3 %)
     - 28,534, 28,536
     - 123,347
   * - angle_ar1_fetch_s12_one_vector (Nc = 32)
     - 456,902 (99.5 %)
     - 457,310 (99.6 %)
     - 56,123, 56,535
     - 459,296
   * - angle_ar1_fetch_s12_nc16_one_vector (Nc = 16, a known failure)
     - 494,435 (107.7 %)
     - 494,433 (107.7 %)
     - 92,236, 92,238
     - 459,296

The "before" column is the tree at bbf25f0 and the "after" column the tree with every change above. The beat register costs the Nc = 32 case 411 AOA cycles, 0.4 cycles a detection, and leaves it 0.4 % under the bound. ``angle_ar1_fetch_s12_vector_sweep`` was not run again.

Still above 32 after these changes, and not changed here:

* ctg_aoa ``out_aoa_rd_valid`` (53 direct loads, 69 reached) and its index. The read enable and the output stage of the result RAM follow it, and ctg_out_list expects the angle fields two cycles after its read, so registering it needs a change on both sides of that port.
* ctg_seq ``tmg_seq_event`` (105). ``frame_start`` enables the registers of the frame number, generation and time in ctg_seq itself. The event word is registered there already and the frame registers could load from it a cycle later, with the start given to the frame records a cycle later too.
* ctg_out_list ``out_cube_list_w_ready`` and ``cfar_out_rd_valid``, which are outside these units.
* The valids of the intakes of ctg_cube: ``out_cube_list_w_valid`` (1,035), ``bfp_cube_record_valid`` (875), ``dfft_cube_wb_valid`` (548) and ``dfft_cube_rd_req_valid`` (80). Each would need an input register with a skid entry, because the intake's ready is formed in the same cycle.
* ctg_bfp ``bfp_out_chirp_ready`` (526), ``rfft_bfp_bin_valid`` (520) and ``rfft_bfp_chirp_valid`` (393) in the front-end record path, and the AXI handshakes of ctg_cube, which carry the SoC budgets.
* ctg_dfft ``dfft_cube_rd_req_ready`` (94) and the NUM_SLOTS bits of ``seq_be_cfg`` (172), the grid counts of ``seq_be_cfg`` in ctg_aoa (182), and ctg_cfar ``seq_cfar_start`` (200 reached, 40 direct) and ``out_cfar_rd_index`` (152).

ctg_cube was synthesized alone after these changes (``make synth-unit SYNTH_UNIT=ctg_cube``, 1,021 s on a shared machine, OpenSTA before placement): 46,705 cells, 26,431 um\ :sup:`2` and 72 macros, worst setup slack +624 ps at WC with no failing endpoint, and worst hold slack +9.8 ps at BC. The worst path runs from ``m_axi_rvalid`` through the burst issue to ``aoa_cube_rd_req_ready``, a port-to-port path that these changes did not touch. The AXI4 inputs of ctg_cube are registered at the port since commit 36992fa, so that path no longer exists. The other units were not synthesized again, so their counts are not timing results, and the whole build was not synthesized on this tree.

Registered inputs of every unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The inputs left above 32 in the list above, and the read advance of the crossing FIFOs that failed the full build at 7f5c1ca, are now registered inside the receiving unit. The counts come from ``make loads LOADS_UNIT=...`` (``scripts/unit_loads.sh``), which reads and maps a unit as above and prints, for the largest bit of each input port, the direct loads and the flops and macro pins reached in the same cycle. Each row was counted on the commit before the change and on the commit of the change.

.. list-table:: Inputs registered after the abort and handshake changes
   :header-rows: 1

   * - Unit and input
     - Before: direct, reach
     - After: direct, reach
     - Change and commit
   * - ctg_tmg and ctg_adc, the ready of ctg_ifm at the descriptor and beat FIFOs
     - every read-register enable (151 and 829 failing endpoints in the full build)
     - 1, 13 (``tmg_ifm_desc_ready``)
     - the output register of ``ctg_fifo_async`` loads only while empty, one word every two core cycles (ac1c780)
   * - ctg_adc ``tmg_adc_cfg``
     - 1,088, 1,664
     - 16, 16
     - pins, window and settings enter an input register with a copy per lane (d97fe04)
   * - ctg_adc ``tmg_adc_window``
     - 518, 1,613
     - 16, 16
     - as above
   * - ctg_ifm ``cfg_bank0``, ``cfg_bank1``
     - 35, 512
     - 2, 2
     - bank settings registered once for the detection and once for the blanking (19af5e9)
   * - ctg_ifm ``ifm_rfft_chirp_ready``
     - 2, 774
     - 2, 2
     - a status register that loads only while empty (19af5e9)
   * - ctg_ifm ``ifm_rfft_ready``
     - 2, 673
     - 1, 11
     - a two-entry output buffer (19af5e9, common skid buffer since 81a85ed)
   * - ctg_rfft ``ifm_rfft_valid``, ``ifm_rfft_beat``
     - 2, 4,836
     - 1, 1
     - an input register for the beat and its valid (57b59a0)
   * - ctg_rfft ``seq_fe_flush``
     - 1, 2,737
     - 1, 1
     - registered with the beat (57b59a0)
   * - ctg_rfft ``ifm_rfft_chirp_valid``, ``ifm_rfft_chirp``
     - 32, 605
     - 1, 1
     - a one-entry status slot and registered bank settings (57b59a0)
   * - ctg_bfp ``bfp_out_chirp_ready``, ``rfft_bfp_bin_valid``, ``rfft_bfp_chirp_valid``
     - reach 526, 520 and 393
     - reach 7, 2 and 7
     - chirp statuses through the record skid buffer, and the encoder's input stage loads whenever it can take a group (1ecac82)
   * - ctg_seq ``tmg_seq_event``
     - 106, 106
     - 1, 1
     - the frame fields load a cycle after the frame start event (47a5454)
   * - ctg_cfar ``seq_cfar_start``
     - 40, 200
     - 4, 5
     - the frame starts from a registered start a cycle after the port (ee0cc72)
   * - ctg_cfar ``out_cfar_rd_index``
     - 4, 152
     - 1, 1
     - the list read strobe and position are registered, the entry still leaving two cycles after the read (ee0cc72)
   * - ctg_aoa ``out_aoa_rd_valid``
     - 53, 69
     - 1, 1
     - the angle-field read registered at the port, the fields still two cycles after the read (d786d61)
   * - ctg_aoa grid counts of ``seq_be_cfg``
     - 182
     - under 32
     - a copy for the beamformer and one for the peak search (d786d61)
   * - ctg_aoa ``aoa_cube_rd_req_ready``
     - reach 828
     - reach 5
     - requests leave through a two-entry buffer written only into an empty entry (d786d61)
   * - ctg_out_list ``out_cube_list_w_ready``
     - reach 2,476
     - reach 5
     - beats leave through a two-entry write buffer (4ff1190)
   * - ctg_out_list ``cfar_out_rd_valid``, ``seq_out_start``, ``seq_be_abort``
     - reach 2,138, 234 and 194
     - reach 1, 1 and 2
     - the list entry and angle fields registered before the record FIFO, the start, the abort and the base registered (4ff1190)
   * - ctg_cube ``out_cube_list_w_valid``, ``bfp_cube_record_valid``, ``dfft_cube_wb_valid``, ``dfft_cube_rd_req_valid``
     - reach 1,035, 875, 548 and 80
     - reach 7, 5, 6 and 6
     - a two-entry skid buffer before each intake (b330a62)
   * - ctg_dfft NUM_SLOTS of ``seq_be_cfg``, ``dfft_cube_rd_req_ready``
     - 172 and 94
     - 9 or fewer and 20
     - NUM_SLOTS registered once per part, a request formed only while the request register is empty (b330a62)

The wide data of a two-entry buffer first loaded and was read from flag and pointer copies per 32-bit group (103aeea), so no control flop of ``ctg_skid_buffer`` drove the whole width, but the output ready then reached every copy through one gate, 86 to 92 flops for a 514-bit beat. The buffer now keeps its whole state (full flag, write and read pointer) once per 48-bit group, and each group forms its own push and pop from the ports and its own state, so the valid and the ready drive one gate per group and reach two or three flop pins per group: ``ifm_rfft_ready`` 39, ``bfp_out_record_ready`` 37 and ``rfft_bfp_ready`` 33 flop pins in ``make loads``, a few above 32 because each also reaches a chirp counter or state of its unit. Several changes add a cycle at a unit boundary: a chirp takes one ADC cycle more through ctg_adc and a few core cycles more through ctg_ifm and ctg_rfft, and the frame fields of ctg_seq and the CFAR start are a cycle later. The unit notes give each figure. The latency cases of target 4 moved by a few cycles (``angle_target4_reduced`` 100,315, ``angle_ar1_fetch_s12_one_vector`` 457,320 and the known failure at Nc 16 494,437 cycles on 4ff1190).

The last inputs above 32 were then registered too. The before column is commit 89e4be2, and the after column the commit of the change.

.. list-table:: Inputs registered last
   :header-rows: 1

   * - Unit and input
     - Before: reach
     - After: reach
     - Change and commit
   * - ctg_rfft ``seq_rfft_table_req``, ``seq_rfft_table_write``
     - 38
     - 12
     - the index and data registers of each window table copy load in every cycle (9d54c4e), which ctg_dfft shares
   * - ctg_dfft ``seq_dfft_table_req``, ``seq_dfft_table_write``
     - 42
     - 1
     - the table access registered in front of the window table (36e2f85)
   * - ctg_dfft ``cube_dfft_rd_beat_valid``
     - 89
     - 3
     - the read beat registered at the port, its valid in three copies (36e2f85)
   * - ctg_cube ``m_axi_rvalid``, ``m_axi_rlast``, ``m_axi_rresp``
     - 639, 376 and 262
     - 1
     - R registered at the port in every cycle, RREADY held high outside reset (36992fa)
   * - ctg_cube ``m_axi_bvalid``, ``m_axi_bid``
     - 239 and 235
     - 1
     - B registered at the port, BREADY held high outside reset (36992fa)
   * - ctg_cube ``m_axi_arready``, ``m_axi_awready``, ``m_axi_wready``
     - 365, 294 and 20
     - 3, 6 and 21
     - AR and AW through two-entry output buffers (36992fa), W through the same ``ctg_skid_buffer`` in the arbiter (15 pins with its first hand-written entries, 21 with the shared buffer's state per 48 bits)
   * - ctg_out_list ``out_cube_list_aw_ready``
     - 36
     - 5
     - the burst length enters its queue a cycle after the address is taken (ae0d92a)
   * - ctg_seq ``s_axil_wvalid``
     - 38
     - 2
     - the W data and strobe registers load whenever WREADY is high (3f7f309)
   * - ctg_seq ``ifm_seq_take_last``, ``cube_seq_frame_done`` (FULL 1)
     - 64 and 33
     - 2 and 1
     - the stamp decision registered per buffer parity, the frame number loaded in every cycle (3f7f309)
   * - ctg_out ``m_axis_tready``
     - 1,729
     - 12
     - the stream port through a two-entry skid buffer (0e720be, counted on e6c1ba5)
   * - ctg_out ``bfp_out_record_valid``, ``bfp_out_chirp_valid``, ``seq_fe_flush``
     - 693, 322 and 258
     - 20, 7 and 1
     - the packer's chirp status loads while it waits, the bank is read a cycle later, the discard level registered (0e720be)
   * - ctg_out ``bfp_out_chirp``, ``bfp_out_record``
     - 151 and 64
     - 1 and 4
     - as above, the exponent byte written from four copies loaded a cycle earlier (0e720be)

Nothing seen at the SoC ports changed, but a few cycles moved inside: read beats reach a back-end client two cycles after RVALID instead of one, write responses are taken a cycle later, the packer of ctg_out takes a cycle more per chirp, and the first beat of a list burst that finds the length queue empty leaves a cycle later. The unit notes give each figure. In the last counts of each unit every input reaches 32 flop or macro pins or fewer in the same cycle, except the valid and ready ports that meet a ``ctg_skid_buffer`` with a wide payload, which reach 33 to 48 pins through one gate per 48 data bits (``dfft_cube_wb_valid`` 48, ``ifm_rfft_ready`` 39, ``dfft_cube_wb_ready`` and ``bfp_out_record_ready`` 37, ``bfp_cube_record_valid`` 36 and ``rfft_bfp_ready`` 33).

Reduced sizes for layout
~~~~~~~~~~~~~~~~~~~~~~~~

A unit past about 40,000 cells runs through layout at a reduced size, set by top parameters whose defaults are the shipped size, so that every submodule and the paths between them are placed and routed. Only the defaults are simulated in the CI set, apart from the reduced ctg_aoa cases of its unit suite. The table gives ``make synth-unit SYNTH_UNIT=... SYNTH_PARAMS=...`` before placement at WC (setup) and BC (hold), with no failing endpoint in any run.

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

Three units stay above 40,000 cells at their smallest size. ctg_aoa at MACS 2 still has 19 multipliers (the correction, two MACs, two squares and the phase step), and going lower would change the datapath rather than its size. ctg_rfft keeps the FFT core's rotator with eight 18 x 18 multipliers at every size (36,450 cells for the core alone at 16 points), and below the macro threshold every buffer becomes flops. The lanes, the ring and the staging of ctg_dfft follow the record format. These units therefore run through layout part by part. The parts of ctg_dfft synthesized alone, all with positive slack:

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

The parts of ctg_aoa were synthesized alone in the same way at the smallest size of the unit, with ``make synth-unit SYNTH_UNIT=... SYNTH_PARAMS=...`` and NUM_CORES=2 on commit 8f6c0b4. A part's parameters are those that ctg_aoa passes down at MACS 2 and MANTISSA_QUEUE_DEPTH 2. Every part is below 40,000 cells, so none needs a size of its own, and no run has a failing endpoint.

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

The setup column is the report's worst slack with the port budgets. In the beamformer, the correction and the fetch it is a path from an input port through the part to an output port (AZ_COUNT to ``beam_correct_release``, NUM_SLOTS to ``correct_pending_take``, COUNT to ``aoa_cfar_rd_valid``), which carries both budgets, 60% of the period, although in ctg_aoa the grid counts and the settings come from flops. The column between flops was taken from the same netlists with OpenSTA (worst path from a flop's clock to a flop's data pin). In the whole unit the worst path is between flops, a z word into a beamformer product (+1,029.0 ps). The parts and the result RAM add up to 72,110 cells and 25,519 um\ :sup:`2`, against 70,708 cells and 25,410 um\ :sup:`2` for the unit in one run, because logic is not shared or merged across the part boundaries. The phase control, the start, abort and setting copies and the gating of the angle fields stay in ctg_aoa itself and were not synthesized alone.

The shipped ctg_cube has 56,293 cells with +612 ps on commit a9c213f, and the shipped ctg_seq 51,988 cells with +1,360 ps on commit 3f7f309 (43,290 at FULL 0).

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

Units after routing
-------------------

``make pnr PNR_UNIT=ctg_bfp`` at commit 0a43f9e took ctg_bfp through the whole flow in 8,856 s on a shared machine: 14,303 synthesized cells, 38,554 placed instances with fill and taps, 2,059 um\ :sup:`2` of cell area at 44% utilization, detailed routing with no violation left and no antenna violation. With the OpenRCX parasitics and the propagated clock tree the worst setup slack is +749 ps at WC and +911 ps at BC (+1,266 ps between registers), and the worst hold slack +35 ps at WC and +43 ps at BC, with no failing endpoint (``syn/reports/pnr_ctg_bfp.txt``). DRC and LVS sign-off were not run.

``make pnr PNR_UNIT=ctg_out_list`` at commit 9cb57f5 (before the AOA ENABLE copies of commit ebe62b1) took 3,873 s with four cores: 12,406 synthesized cells, 35,816 placed instances, 2,095 um\ :sup:`2` at 44% utilization, no detailed-routing or antenna violation. The worst setup slack is +768 ps at WC and +1,329 ps at BC (+1,380 ps between registers), and the worst hold slack +32 ps at WC and +37 ps at BC (``syn/reports/pnr_ctg_out_list.txt``).

``make pnr PNR_UNIT=ctg_out`` at commit d6bd583 stopped in clock tree synthesis. After the tree was built, 1,552 endpoints missed hold, the worst -82 ps at the write-data pins of the packet buffer's fakeregfile_128x64 macros, and the flow's repair stopped at its buffer limit (RSZ-0060) after inserting 4,416 hold buffers. Clock tree synthesis built separate trees for the registers (3,068 sinks, four to five levels) and for the macros (three levels). This was the first attempt at ctg_out, and its logs were not kept.

Clock tree and hold repair
~~~~~~~~~~~~~~~~~~~~~~~~~~

The register-file macros have one Liberty view for both corners, and it requires 50 ps of hold on every input pin against the write or read clock. A DFFHQNx1 at BC takes 48 ps from clock to output, so a macro input driven straight from a flop misses hold by 2 ps even with ideal clocks, which is the -2 ps at BC in the netlists above. Any clock skew that makes a macro's clock later than that of the flop adds to it. A BUFx2 at BC adds about 18 ps, so a miss of 82 ps takes five hold buffers on every such path.

By default the flow's clock tree synthesis gives the macro clock pins a tree of their own, drives the registers from a second tree below one buffer, and then inserts delay buffers so that every macro's clock latency meets the average latency of the register tree. The split is meant for macros whose Liberty view gives a clock insertion delay, which the fakeram and fakeregfile views do not. Because the macros are matched to the average register latency, every flop clocked earlier than the average launches into them with that difference added to the 2 ps. The packet buffer's 128 write-data flops each drive 16 macros, so most of the 2,048 write-data pins were affected. We did not have the logs to measure the latencies of the first run, so this cause is inferred from the tree structure it reported.

The flow version on this machine offers the following settings for the clock tree and hold repair. ``HOLD_SLACK_MARGIN``, ``SKIP_CTS_REPAIR_TIMING``, ``CTS_BUF_DISTANCE`` and ``CTS_ARGS`` exist. There is no ``MAX_REPAIR_BUFFER_COUNT``, and the buffer budget of repair is only the ``-max_buffer_percent`` option of ``repair_timing``, 20% of the instances by default. ``clock_tree_synthesis`` accepts ``-delay_buffer_derate``, but the latency balancing in the OpenROAD sources we read does not use it, so only ``-no_insertion_delay`` turns the split and the delay buffers off. We now run every layout with these changes:

* ``CTS_ARGS`` is the flow's default ``-sink_clustering_enable -repair_clock_nets`` with ``-no_insertion_delay``, so the macros are sinks of the one tree with the registers and no delay buffers are inserted.
* ``HOLD_SLACK_MARGIN`` is 10 ps, so repair after clock tree synthesis and after global routing leaves room for the extracted parasitics of the routed design.
* ``syn/run.sh`` skips the flow's repair after clock tree synthesis and makes it in the flow's post-CTS hook with ``-max_buffer_percent 40``, then legalizes the placement again as the flow does. The repair after global routing keeps the flow's budget.

No clock period, latency or exception was changed. ctg_bfp and ctg_out_list were routed before the change and were not run again with it. The second layout of ctg_out with these settings has not been run, because the whole-build synthesis held most of the machine's memory until the time set aside for it had passed. Whether the settings close hold at the packet buffer is therefore not known.

Gate-level checks
-----------------

``make gate`` runs two simulations of a synthesized netlist, outside CI. It takes ``1_2_yosys.v`` of the head build from the results of ``make synth``, and ``GATE_NETLIST`` names another file. The top that the netlist holds, ``ctg_rsp_head`` or ``ctg_rsp_full``, selects the harness case and the list of control outputs. The target fails when either check fails, when the netlist is missing or holds neither top, when Yosys, Verilator, Icarus Verilog, g++ or GNU time is missing, or when a full-build step would need more memory than the machine has free (see below).

* The C++ harness runs one short frame with the netlist in place of the RTL and compares it with the model as the RTL runs do. Verilator reads no UDP table, so Yosys gives every ASAP7 cell the function of its WC Liberty view and flattens the cells into the netlist, and the RAM macros take their models from ``syn/models``. The bound checkers are left out because they bind to RTL modules. The initial state is random, as in the RTL runs.
* Icarus Verilog runs the same netlist from X with the platform's Verilog cell models (the ``*RVT*.v`` files and ``empty.v``) and the macro models, so no flop and no macro word has a value at time zero. Both resets are asserted from time zero. The ADC reset is released after eight ADC cycles and the core reset 53 ns later, with every input held at a known value, every ready input high and no write response or read data offered. For 4,096 core cycles after the release, every control output in the table below must be 0 or 1 at each falling edge of ``core_clk``. Unknown bits of the data and address outputs are counted and reported but do not fail the check.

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

The full case does not compare the RD map at the CFAR input, because its monitor binds into ``ctg_cfar``, and it runs no float check of the model. Its own memory-order check counts the reads after the last write-back response as the angle fetch, which reads the Doppler cube in place.

Both simulations have zero delays, and the netlist has no clock tree yet. No path delay or timing check is simulated.

The X check starts once the Verilator translation has ended and runs beside the C++ build and the harness run, so the three steps of about 10 GiB or more (flattening, translation and Icarus compile) never overlap. The check at the start of each step sees the memory that the steps already running leave free.

``dv/gate/run.sh --rtl head|full DIR`` builds the same case into the RTL harness with the bound checkers and runs it, which gives the reference for a netlist run.

The full path on the RTL
~~~~~~~~~~~~~~~~~~~~~~~~

We ran the full path on the RTL of a clone of commit db2812b with these gate-level files, because the full netlist does not fit the machine (see below). ``gate_full_short`` passes on the RTL harness with the bound checkers for seeds 1 to 12. Seed 1 takes 63,599 core cycles and 3.2 s, with 37 detections of which 32 are listed and 5 overwritten, a grid of 11 x 3 vectors, 2,053 write and 224 read bursts and 32 angle-fetch bursts. The twelve seeds list from 2 to 42 records, and four of them overflow the list. Seed 1 of both gate cases passes again on a clone of commit a9c213f, with the same cycle counts (63,599 for ``gate_full_short`` and 44,129 for ``gate_stream_short``).

The X-check testbench was compiled by Icarus Verilog against the port declarations of the full netlist of commit 7f5c1ca, whose ports equal those of ``ctg_rsp_full`` on this tree, with no port warning. With those ports undriven, the check fails as it must, with all 18 control outputs unknown in every cycle. Verilator's lint of the testbench against the RTL of both tops gives no warning on the testbench's connections.

The netlist path of ``run.sh`` was run end to end for both tops on stand-in netlists of two cells with the tops' ports, whose ``irq`` comes from a flop that no reset sets. Every step ran, and both checks failed as they must: the harness case timed out on its first register write and the X check found ``irq`` unknown in every cycle.

Memory of the full netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~

The full build's netlist of commit 7f5c1ca has 1,951,950 cells (1,950,760 standard cells and 1,190 macros), 2.30 times the 849,421 of the head netlist of commit a639d21. We estimate each step's peak memory from the head run, scaled by the number of cells. The machine has 24,104 MiB, and a layout and other builds run on it at all times.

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

The Verilator translation alone needs more than the whole machine, and the flattening and the Icarus compile need nearly all of it, so the full netlist was not simulated. ``run.sh`` computes the same estimates from the cells of the netlist it is given and, for the full top, refuses every step whose estimate is above MemAvailable, before any step runs and again at the start of each step. On the netlist of commit 7f5c1ca it refused the flattening, the Verilator translation and the Icarus compile (MemAvailable 15,683 MiB) and failed without simulating. The head build's steps were measured on this machine and run without that check. The C++ build's estimate is taken per job, times the number of jobs.

Head netlist of commit a639d21
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran ``make gate`` on the netlist of commit a639d21 (``make synth``, 2,634 s of synthesis): 849,083 standard cells and 338 register-file macros, 849,421 cells in the synthesis report. The tree was a clone of that commit with the gate-level files of commit 3c6c0e7, so the harness and the model were those of the netlist. It ran on the shared machine with three build jobs and passed in 4,460 s. The peak memory of a step is that of its largest process.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time (s)
     - Peak memory (MiB)
   * - Yosys flattening with the cells' Liberty functions
     - 375
     - 9,924
   * - model library
     - 13
     - 146
   * - Verilator translation
     - 896
     - 12,620
   * - C++ build of the harness
     - 1,317
     - 947
   * - harness run of ``gate_stream_short``
     - 56
     - 57
   * - Icarus compile
     - 130
     - 9,574
   * - Icarus run, 4,096 cycles after reset
     - 1,673
     - 3,542

Both checks pass. ``gate_stream_short`` (seed 1) ran 44,129 core cycles, the same as the RTL run of the case, which takes 0.8 s. Each of the four MMIC outputs had 32 edges and ``sync_out`` two, with no deviation, and all 16 chirps and 32 packets of the stream equal the model. In the Icarus run every control output was known at the end of reset and in each of the 4,096 cycles after it. All 128 bits of ``m_axis_tdata`` were still unknown at the end with ``m_axis_tvalid`` low, as expected for data that no chirp has written yet.

An earlier run from a clone of commit f8084d3, with the same harness and model, gave the same results under a heavier load (417 s for the Icarus compile and 2,767 s for the Icarus run). Its Verilator step translated and compiled in one process, which kept its 12.6 GiB through the C++ build and was stopped there, so translation and C++ build are now separate steps.

Limits
~~~~~~

Only the head build's netlist has been simulated, and each run used seed 1 only. The Icarus run covers reset and an idle device, with no register access and no frame. The harness run uses the Liberty functions of the cells rather than their Verilog models, so it does not check the two against each other.

What was not run
----------------

* The full build was last synthesized on commit 89e4be2 and the head build on commit a639d21. The inputs registered last, the skid buffer state per 48 bits and the registered cube port were checked by load counts and unit runs only, and the head build has no timing report on its current RTL.
* Clock tree synthesis and routing passed for ctg_bfp and ctg_out_list only, and stopped in clock tree synthesis for ctg_out. The clock tree and hold repair settings made after that run have not been through a layout. No unit was placed or routed after the timing changes, and DRC and LVS were run for none.
* ctg_adc was not placed as a whole. Its own synthesis gives 384,136 cells and 52,184 um\ :sup:`2`. Synthesis and floorplan took an hour on one core, and the run was stopped early in global placement (overflow 0.96) because it could not finish in the time. The halfband filter was placed at one lane instead, and the rest of the unit is covered only by the head build's timing before placement, including the beat FIFO paths above.
* ctg_ifm (117,012 cells in its own synthesis) and ctg_rfft (256,644 cells and 113,896 um\ :sup:`2` at commit b871c9b) were started last. Both finished synthesis and the initial floorplan (about 28 and 35 minutes on one core) and were stopped in macro placement, because global placement could not finish in the time. Neither has a timing figure after placement.
* The head build was synthesized once, at the halfband change. The synthesis time is not comparable with the earlier 65 minutes, because the machine was shared with other jobs.
* A variant of the filter with offset-binary terms (every term a narrow unsigned value and one constant) cut the filter from 200,405 to 177,077 generic gates before technology mapping, 12% fewer. It was not taken further.
