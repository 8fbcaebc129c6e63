ctg_cfar
========

ctg_cfar tests every cell of the range-Doppler map as it arrives from ctg_dfft and keeps the detections in an M-deep list, which the detection-list writer of ctg_out reads once the map is done. The arithmetic (range and Doppler arms, test, local maximum, list) is defined in :doc:`../backend`. This note covers the organization, the pipeline and the ports.

The map arrives in scan order, rows from R - 1 down to 0 and each row as bins 0 to Nc - 1. A row can be tested only when every row of its window has arrived, so the test trails the input by L + 1 rows, where L = max(Gr + Tr, 2) with the range arm on and L = 2 with it off. The two-row floor keeps rows i - 1 and i - 2 whole when the local maximum looks across the Doppler wrap. The last L + 1 rows are tested after the last cell has arrived, at one cell per cycle with no input.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``ctg_cfar``
     - unit top: frame settings, step counters, pipeline alignment, decision, status
   * - ``ctg_cfar_lines``
     - 33 line-buffer rows, one RAM each, read as a whole column every step
   * - ``ctg_cfar_range``
     - table 3, the tap ring, one weighted tap per row slot, side sums, edge rule, mode and arm test
   * - ``ctg_cfar_adder_tree``
     - pipelined two-input adder tree, one level per stage
   * - ``ctg_cfar_doppler``
     - the row under test in four RAM copies, running side sums, the OS window and arm test
   * - ``ctg_cfar_sorter``
     - sorted OS window (two cells out and two in per step) and the next row's window
   * - ``ctg_cfar_peak``
     - local-maximum test over three columns with the Doppler wrap and the tie rule
   * - ``ctg_cfar_list``
     - M-deep circular list, counts and the read port

Ports
-----

Every port is in the ``clk`` domain. Pulses last one cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock and active-low asynchronous reset
   * - ``seq_be_cfg``
     - in
     - ``ctg_be_cfg_t``
     - settings of the frame (LOG2_CHIRPS, BIN_COUNT, CFAR_*, LIST_DEPTH), stable from ``seq_cfar_start`` to the end of LIST
   * - ``seq_cfar_start``
     - in
     - 1, pulse
     - start of DOPPLER. The unit registers it and starts the frame a cycle later, and the list and its counts are cleared a cycle after that.
   * - ``seq_be_abort``
     - in
     - 1
     - abort level (see Abort)
   * - ``cfar_seq_done``
     - out
     - 1, pulse
     - the last cell is tested and the list is final
   * - ``cfar_seq_busy``
     - out
     - 1
     - from the cycle after ``seq_cfar_start`` to the cycle after ``cfar_seq_done`` or an abort
   * - ``cfar_seq_idle``
     - out
     - 1
     - no frame work is held
   * - ``seq_cfar_table_req``, ``seq_cfar_table_write``
     - in
     - 1
     - table 3 access, one cycle, only while ``cfar_seq_busy`` was low in the cycle before
   * - ``seq_cfar_table_index``, ``seq_cfar_table_wdata``
     - in
     - 5, 16
     - entry and write data
   * - ``cfar_seq_table_rvalid``, ``cfar_seq_table_rdata``
     - out
     - 1, 16
     - read data, four cycles after the request
   * - ``dfft_cfar_cell_valid``, ``dfft_cfar_cell_ready``
     - in, out
     - 1
     - cell handshake. Ready is high from the end of the tap-ring load (about 40 cycles after the start) to the cycle after the last cell, and throughout an abort. A cell is registered at the port and enters the scan in the next cycle.
   * - ``dfft_cfar_cell``
     - in
     - ``ctg_rd_cell_t``
     - the map word. The position fields go to the checker only, because the unit counts its own steps.
   * - ``cfar_out_count``, ``cfar_out_overwrites``
     - out
     - 11, 19
     - COUNT = min(n, M) and the overwrite count, stable from ``cfar_seq_done`` to the next start
   * - ``out_cfar_rd_valid``, ``out_cfar_rd_index``
     - in
     - 1, 10
     - list read, position n from the oldest entry
   * - ``cfar_out_rd_valid``, ``cfar_out_rd_entry``
     - out
     - 1, ``ctg_detection_t``
     - answer two cycles after the read, straight from the list RAM. Reads count only between ``cfar_seq_done`` and the next start.

Steps and row periods
---------------------

The unit advances in steps. A step is a cell taken from ctg_dfft, or a flush step after the last cell. Step c of row period p (c = 0 to Nc - 1) writes input row R - 1 - p at bin c and reads bin c of every stored row, while the row under test is i = R + L - p. The frame has (R + L + 1) Nc + 1 steps. The extra step decides the last cell.

Each step reads a column and tests the cell at the same bin, but the local maximum needs bin c + 1, so the decision on a cell is taken by the next step. The cell at bin Nc - 1 is decided by step 0 of the next period, which takes its right-hand neighbours (bin 0) from a copy of the period's first column.

Line buffers
~~~~~~~~~~~~

There are 33 row slots (2 x 16 + 1), each a ``ctg_ram_1r1w`` of 256 words of 24 bits with a registered output. Row r sits in slot (R - 1 - r + L + 1) mod 33, so the row under test is in slot p mod 33 and row i + k in slot (p - k) mod 33. The cell of a step is written into its slot one cycle after the step, from a registered copy of the write kept for each slot. With L = 16 the incoming row overwrites row i + 16, and the column read of the same step has by then taken the old word. The next read of that address is a row period later. Rows outside the map are never used: the range arm drops a side that reaches past the map, and the local maximum leaves out rows i + 1 above R - 1 and i - 1 below 0.

The read address of every group of four slots is a registered copy of the step bin, loaded with the bin of the next step, so it equals the step bin in every cycle. Four rows are taken out of each column: i + 1, i, i - 1 and i - 2. Each is an AND-OR of the 33 words with a one-hot pick registered in stage 1, one flop per row and slot. Row i - 1 also fills the Doppler buffer for the next period.

Range arm
~~~~~~~~~

Every slot has a tap of weight, lead flag and lag flag, and every column word is multiplied by its slot's weight in one stage. Each slot has its own copies of the ring fill and move controls and of the column valid. Slots on the lead side and on the lag side feed two 33-input adder trees of six stages. Every add of a tree has its own copy of the valid, which loads its sum and the copy of the add it feeds. The taps form a ring that moves one slot per row period with the row under test. The ring is loaded at each start through its shift path in 33 cycles, from table 3 and Gr and Tr, for offsets 1 to 16, -16 to -1 and 0, so the weights follow the table at the start of the frame. The edge rule, the >> 16 and the mode take one stage, the multiply by RANGE_SCALE the next, and the comparison with P x 256 the third.

Table 3 is 32 words of flops behind a table port that the unit registers once. The request, its direction and the index are kept in two copies, one per half of the weight bits, and the write data once, so the port registers of ctg_seq_table drive only these flops. Reads take the same stage as writes, which keeps the accesses in port order. An access reaches the table at the latest in the cycle of a start, and the ring reads of that start begin four cycles later.

Doppler arm
~~~~~~~~~~~

The Doppler buffer holds the row under test and the next row, in four copies. Each copy is one ``ctg_ram_1r1w`` of 512 words of 24 bits, whose top address bit is the row, so each row sits in its own macro. The RAM wrapper folds two words into a macro row, so the low address bit of a write drives 48 mask pins of the macro. The RAM therefore takes two copies of the write enable and address, one per macro, registered from stage 2 and kept apart in synthesis, and the write stays in stage 3. A read returns after one cycle from the row under test, and a register per copy takes it in the next, so the word arrives in stage 5. Going from cell d to d + 1 brings in bins d + Gd + Td + 1 and d - Gd and takes out bins d + Gd + 1 and d - Gd - Td, all modulo Nc, and each copy reads one of them every step.

In CA, GO and SO modes the two side sums run on. The sums of cell 0 are formed while the row enters the buffer in the period before, from the bins Gd + 1 to Gd + Td and Nc - Gd - Td to Nc - Gd - 1, and are loaded at step 0. Every later step adds the change of each side (one subtraction in the stage before and one addition in the loop).

In OS mode the 2 Td cells of the arm are kept sorted in 32 places, with empty places marked by a top bit and sorted to the end. Each step removes the two leaving values and inserts the two entering ones in one cycle. The first copy of each leaving value is found from the thermometer of comparisons against the current window (an equal second value takes the place after the first), the kept values close up by zero, one or two places, and the entering values, ordered beforehand, are merged in by their own thermometers. The window of cell 0 is built by insertion while the row enters the buffer and is loaded at step 0. The estimate is place OS_RANK - 1 of the window, taken with a one-hot pick that is registered from OS_RANK and kept once per 8 output bits. The ordered pairs and the fill value are kept twice, and each copy feeds the comparisons and insertions of one half of the window. The load, update and build controls of both windows are registered once per place from stage 5.

Local maximum and decision
~~~~~~~~~~~~~~~~~~~~~~~~~~

``ctg_cfar_peak`` keeps the two previous columns and the period's first column and applies the tie rule of :doc:`../backend` (Local maximum). Across a period boundary the column of bin Nc - 1 was taken with the row one higher, so its rows are used shifted by one. The decision stage joins the arm results of a cell with the local maximum that the next step brings and writes a detection into the list.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - step, line-buffer read
   * - 1
     - tap ring moves at the first step of a period, line-buffer write of the step's cell, row picks
   * - 2
     - column registered by the RAM wrapper, tap multiplies, Doppler addresses
   * - 3
     - four rows of the column, Doppler buffer write and reads, local maximum
   * - 4 to 9
     - adder trees
   * - 5, 6
     - Doppler cells, then the sorted pairs and side changes
   * - 6
     - Doppler sums and OS window
   * - 7, 8
     - Doppler estimate, then its multiply by DOPPLER_SCALE
   * - 9, 10
     - Doppler comparison. Range edge rule and mode.
   * - 11, 12
     - range multiply, then comparison
   * - 12
     - decision of the cell before
   * - 13
     - list write

``cfar_seq_done`` rises 14 cycles after the final step. A cell enters the scan a cycle after the port takes it, so from the first cell at the port to ``cfar_seq_done`` a map takes R Nc + (L + 1) Nc + 15 cycles when ctg_dfft sends one cell per cycle. The unit testbench measured 4,815 cycles for R = 64, Nc = 64 with L = 10 and 33,487 cycles for R = 512, Nc = 64 with L = 10, each with the input taken at one cell per cycle without a stall. R = 1,024, Nc = 256 with L = 16 measured 266,510 cycles before the cell register was added and was not run again.

Timing
------

Synthesis of the unit alone (Yosys, ``synth -flatten`` with the ASAP7 macro models) was used to count the loads of every flop-driven net. Controls that drove many enables, selects or macro pins are kept as copies in their own ``(* keep *)`` flops, because Yosys merges equal flops otherwise. The copies are loaded one stage early, so every unit output keeps its cycle, and the unit suite measured the same cycle counts as before.

.. list-table:: Flop-driven nets of ctg_cfar by load count
   :header-rows: 1

   * - Loads
     - Before
     - After
   * - above 32
     - 216
     - 388
   * - above 64
     - 117
     - 1
   * - above 128
     - 14
     - 0
   * - largest
     - 1,516 (stage 2 valid)
     - 77 (stage 2 valid)

The count above 32 rose because each copy drives 25 to 50 loads.

The frame settings and the scan counters load in every idle cycle instead of on the start pulse. The frame starts from a registered copy of ``seq_cfar_start`` a cycle after the port, and M, the state, the write slot, the tap-ring load and the decision stage take that copy. The list clears a cycle later again, with M already registered. Only busy, the read window and the start register see the port itself, so busy still rises in the cycle after the start and the unit is never idle in between. The settings hold from the back end's start, and a start always finds the unit idle. The tap ring loads from a registered copy of Gr and Tr, and the Doppler offsets of the frame settings from a registered copy of Gd and Td, so neither reaches back to the setting port.

.. list-table:: Inputs of ctg_cfar above 32 loads, before and after (load counter of :doc:`../synthesis`, largest bit of each port)
   :header-rows: 1

   * - Input
     - Loads before (direct, reach)
     - Loads after (direct, reach)
   * - ``seq_cfar_start``
     - 40, 200
     - 4, 5
   * - ``out_cfar_rd_index``
     - 4, 152
     - 1, 1
   * - ``out_cfar_rd_valid``
     - 1, 41
     - 1, 1
   * - ``seq_be_cfg`` (Gr before, Tr after)
     - 3, 46
     - 3, 29

The abort and the cell port are registered as well. The abort is kept in three copies, one for the scan control, one for the pipeline and one for the decision and status flops. A cell, its valid and its power go into a register that loads in every cycle, and the scan takes the cell from there a cycle later. Ready depends only on the state and the registered abort. The state leaves RUN only on the registered last cell, so a cell taken at the port is never refused by the scan. The loads of these inputs before and after are given in :doc:`../synthesis`.

The 29 x 16 threshold multiply of each arm and the 24 x 16 tap multiplies stay in one stage. A registered multiply alone, mapped to ASAP7 RVT cells at the slow corner without wires, had its output settle 1.80 ns (29 x 16) and 1.63 ns (24 x 16) after the clock edge, against 1.48 ns for 16 x 16, which leaves about 0.8 ns of the 2.6 ns period. No placed timing of the unit has been run.

Reduced size
~~~~~~~~~~~~

The top parameter ``REACH`` (default 16, the largest Gr + Tr and Gd + Td) sets the line-buffer slots to 2 REACH + 1, the taps and ring steps of the range arm to match and the sorted window of OS mode to 2 REACH places. The side trees keep the inputs and the six stages of the full reach, with zero terms for the slots left out, so the pipeline stages are those of the full size. It exists only to run the unit through a layout at a size the machine can take, and every submodule stays in. At the default the unit is unchanged, and only the default is simulated.

``make synth-unit SYNTH_UNIT=ctg_cfar SYNTH_PARAMS="REACH 2"`` with NUM_CORES=1 (1,524 s on a shared machine) gave 39,265 cells, 13,360 um\ :sup:`2` with 29 macros, worst setup slack +283 ps at WC with no failing endpoint and worst hold slack +1.3 ps at BC, before placement. The worst path runs from a line-buffer write copy through its own enable, a net of 25 loads.

``make loads LOADS_UNIT=ctg_cfar`` counts the shipped size. The counter's netlist steps run by hand with REACH 2 given to read_slang gave the same figure for every input on commit 0367071. On commit 04e819e every input port of the shipped size reaches 29 flops or macro pins or fewer in the same cycle:

.. list-table:: Inputs of ctg_cfar on commit 04e819e (``make loads LOADS_UNIT=ctg_cfar``, largest bit of each port)
   :header-rows: 1

   * - Input
     - Largest bit
     - Direct loads
     - Same-cycle reach
   * - ``seq_be_cfg``
     - 125 (Tr, bit 0)
     - 3
     - 29
   * - ``seq_cfar_start``
     - 0
     - 4
     - 5
   * - ``seq_be_abort``
     - 0
     - 3
     - 3
   * - ``seq_cfar_table_req``, ``seq_cfar_table_write``, ``seq_cfar_table_index``
     - 0
     - 2
     - 2
   * - ``seq_cfar_table_wdata``
     - 0
     - 1
     - 1
   * - ``dfft_cfar_cell_valid``
     - 0
     - 1
     - 1
   * - ``dfft_cfar_cell``
     - 21 (power)
     - 1
     - 1
   * - ``out_cfar_rd_valid``, ``out_cfar_rd_index``
     - 0
     - 1
     - 1

List
----

Detections enter a ``ctg_ram_1r1w`` of 1,024 entries in scan order. The write slot wraps at M. While fewer than M are held the count rises, and after that every write replaces the oldest entry and the overwrite count rises. The oldest entry is slot 0 until the list wraps and then the next slot to be written. The read strobe and position are registered at the port. In the next cycle the read port forms slot = oldest + n and oldest + n - M side by side, takes the second when it is not negative and reads the RAM, whose output goes to the readers without a further register. An entry therefore still comes two cycles after its read, and the read strobe and position each load one flop.

ctg_aoa reads the list during AOA and the list writer during LIST through the same port, which the full top shares between them.

The detection record reports the estimate of the Doppler arm when it is on, else that of the range arm, else 0. The edge flags are set only with the range arm on.

Abort
-----

The unit registers ``seq_be_abort`` at the port, in three copies (scan control, pipeline, decision and status), and acts on it from the next cycle. While the registered level is high the unit drops its frame. Every pipeline stage is emptied, the state returns to idle, no list write or done pulse follows, and the cell port takes and drops every cell it is offered. ``cfar_seq_idle`` is high from the second cycle after the abort starts, and a start must not come in the cycle after the abort falls, which the checker asserts. An abort after ``cfar_seq_done`` leaves the list readable until the next start, so the list writer can complete the bursts whose addresses ctg_cube has already taken.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
   * - line buffers
     - 33 RAMs of 256 x 24 bits (202,752 bits)
   * - Doppler buffer
     - 4 RAMs of 512 x 24 bits (49,152 bits)
   * - list
     - 1 RAM of 1,024 x 73 bits (74,752 bits)
   * - table 3
     - 32 x 16 bits (512 bits, flops)
   * - OS windows
     - 2 x 32 x 25 bits (flops)

Assertions
----------

``ctg_cfar_checker`` is bound to ctg_cfar and ``ctg_cfar_sorter_checker`` to the OS window, in ``rtl/sva/``. They check:

* the valid/ready rules of the cell port, and ready in every cycle from the first cell of the map to the last;
* every cell taken at the row and bin of the scan order, with its first, last and map-last flags;
* no table request in the cycle after busy, no table access at the weight RAM during a ring read, busy after each start, done only inside a frame and starts only outside one and with the unit idle, idle only with no step in flight;
* equal copies of the weight table request and of the Doppler buffer writes;
* line-buffer slots within the 33 slots, COUNT never above M, and list reads only between done and the next start;
* both OS windows sorted at every cycle.

Verification
------------

The unit testbench in ``dv/unit/cfar`` drives random maps through the cell port with random valid gaps and compares the list, read through the list port in a random order, and the bytes the list writer writes, with the back-end model (``Backend::detect`` and ``Backend::list_writes``). ``make -C dv/unit/cfar test`` runs 26 cases in a few seconds: every mode of each arm, OS with several ranks, Gr + Tr = 16 at the smallest R, Gd + Td = 16 at Nc = 64, small and widest arms at Nc = 16, R at its smallest with the range arm on and off, targets across the Doppler wrap, two saturated cells at bins Nc - 1 and 0, range edges, plateaus, an empty list, M = 1, M reached exactly, M + 1, M = 1,024 with 1,500 detections, aborts while cells arrive, in the flush and in the list writer, an SLVERR record response, the angle fields with AOA on and off, and the throughput at R = 64 and at the default size. ``make -C dv/unit/cfar long`` runs the largest map, R = 1,024 by Nc = 256, and ``make -C dv/unit/cfar seeds`` runs every case again on 40 further seeds.
