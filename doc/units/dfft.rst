ctg_dfft
========

ctg_dfft runs the DOPPLER phase of the full build. It fetches the range cube of a frame segment by segment into a corner-turn ring, transforms every channel over the loops with the shared streaming FFT core, writes the Doppler cube back in place through ctg_cube and sums the channel powers into the rows of the range-Doppler map, which it hands to ctg_cfar. The arithmetic is defined in :doc:`../backend` and :doc:`../fft`.

A segment (p, t) is the Nc records of bin pair p and slot t, 32 channels of Nc loops. The fetch asks ctg_cube for segments in the order of the phase, bin pairs from p = R/2 - 1 down to 0 and slots from t = 0, and writes the returned beats into free slots of the ring. The feed takes the segments from the ring in the same order and presents each channel to the FFT core as Nc/2 pairs (x[n], x[n + Nc/2]), channel after channel with no gap. The output side counts the results as they leave the core, scales them to 16 bits, writes them into the write-back staging and adds their powers into the map rows. The write-back reads a finished segment back by Doppler bin, recompresses it per group of 16 receivers and sends records to ctg_cube. The drain sends each finished pair of map rows to ctg_cfar.

Ports
-----

Every port is in the ``clk`` domain. Pulses last one cycle.

.. list-table:: Clock, reset, settings and phase
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock and active-low asynchronous reset
   * - ``seq_be_cfg``, ``seq_be_frame``
     - in
     - ``ctg_be_cfg_t``, ``ctg_be_frame_t``
     - settings of the frame (NUM_SLOTS, LOG2_CHIRPS, BIN_COUNT, WINDOW_EN, DOPPLER_SHIFT, NCI_SHIFT) and its cube buffer, stable for the phase
   * - ``seq_dfft_start``
     - in
     - 1, pulse
     - start of DOPPLER, only while ``dfft_seq_idle`` is high
   * - ``seq_be_abort``
     - in
     - 1
     - abort level (see Abort)
   * - ``dfft_seq_done``
     - out
     - 1, pulse
     - the last map cell and the last write-back record have been taken
   * - ``dfft_seq_busy``
     - out
     - 1
     - high from the cycle after the start, low from the cycle of done or, after an abort, once the unit is empty
   * - ``dfft_seq_idle``
     - out
     - 1
     - no phase runs and nothing of the unit is in flight, registered

.. list-table:: Memory side, to and from ctg_cube
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``dfft_cube_rd_req_valid``, ``dfft_cube_rd_req_ready``
     - out, in
     - 1
     - read request handshake, request from a flop
   * - ``dfft_cube_rd_req``
     - out
     - ``ctg_cube_rd_req_t``
     - one exponent beat (``beats`` = 1) or the 64 mantissa beats of 32 records (32 beats of 16 records at Nc = 16)
   * - ``cube_dfft_rd_beat_valid``
     - in
     - 1
     - a beat is returned, taken in every cycle
   * - ``cube_dfft_rd_beat``
     - in
     - ``ctg_cube_rd_beat_t``
     - beats in request order. An error beat carries zero data and is used as such.
   * - ``dfft_cube_wb_valid``, ``dfft_cube_wb_ready``
     - out, in
     - 1
     - write-back handshake, record from one of two registers. The valid is low in the cycle after each transfer.
   * - ``dfft_cube_wb``
     - out
     - ``ctg_cube_wb_t``
     - record (p, t, d) and its exponent byte, records of a segment in order of d

.. list-table:: Map output and window table
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``dfft_cfar_cell_valid``, ``dfft_cfar_cell_ready``
     - out, in
     - 1
     - cell handshake, cell from one of two registers
   * - ``dfft_cfar_cell``
     - out
     - ``ctg_rd_cell_t``
     - the map in scan order, rows 2p + 1 then 2p from p = R/2 - 1, bins 0 to Nc - 1, with the row and map flags
   * - ``seq_dfft_table_req``
     - in
     - 1, pulse
     - access to table 2
   * - ``seq_dfft_table_write``
     - in
     - 1
     - 1 for a write, valid with the request
   * - ``seq_dfft_table_index``, ``seq_dfft_table_wdata``
     - in
     - 8, 16
     - entry and write data
   * - ``dfft_seq_table_rvalid``, ``dfft_seq_table_rdata``
     - out
     - 1 pulse, 16
     - read data, exactly 4 cycles after a read request

Corner-turn ring
----------------

The ring holds 3,072 records of 64 bytes with the exponent nibble of each half, and is used whole as 3,072 / Nc segment slots (12 at Nc = 256, 192 at Nc = 16). Record k of a segment in slot s sits in bank k[L-1] at row s Nc/2 + (k mod Nc/2), so records k and k + Nc/2 are in different banks and one cycle reads both. Each bank is split into the two 32-byte halves of a record, which are the two bins of the pair, and a channel of bin b reads only half b. The word of a half carries its 4-bit exponent next to the 256 data bits, so the feed decodes a sample from one word.

Each of the four RAMs is one ``ctg_ram_1r1w`` of 260 bits with five address and enable copies, one per column group of 52 bits, which the wrapper spreads over its tiles. Every column group takes its own registered copy of the write enable, write row, read enable and read row, and each of the four RAMs has its own 260-bit write-data register, so no flop drives more than one column group's macros. A write lands one cycle after the fetch presents it. The segment-ready pulse follows the last write by one cycle, so the feed still reads only rows already written. A read returns its words three cycles after the feed issues it, and all four RAMs return their words. The feed picks the half and receiver of its channel from them with one-hot picks registered a cycle ahead.

The fetch asks for a chunk of 32 records as its exponent beat followed by its mantissa beats. The exponent beat is kept in a register and gives each mantissa beat that follows its nibble, so the exponent plane needs no storage of its own. At Nc = 16 one exponent beat holds two segments, and a read must start on a beat boundary. The request for an odd segment then names the segment before it with loop 0, and the fetch takes the upper 16 bytes. That beat is read once for each of the two segments, and only the bytes of the asking segment are used.

While the mantissa beats of a segment arrive, the fetch keeps, for each of its 32 channels, the largest len(mag) of the decoded samples. The length needs no decoded sample, because len(mag(m 2\ :sup:`e`)) is len(mag(m)) + e for mag(m) > 0, e for m = -1 and 0 for m = 0. The 32 lengths go into the hint RAM at the segment's slot when its last beat arrives, and the feed presents 2\ :sup:`len` - 1 to the core, which has the same length as the OR of the magnitudes and therefore gives the same input shift.

A slot is given to a segment when its first request is issued and is returned when the feed has issued its last read of the segment. The fetch issues requests as long as a slot is free, so the look-ahead is every slot but the one being read, 11 segments at Nc = 256 and 191 at Nc = 16, and it runs across bin pairs. A request is issued only for a slot that is already held, so every beat has room before it is asked for. A request is formed only while the request register is empty, not in the cycle it is taken, so ``dfft_cube_rd_req_ready`` reaches the register's valid flop and the outstanding count and never the issue position or the credit. Requests then leave at most every other cycle, far faster than their 1 to 64 beats return.

Feed and core
-------------

The feed starts a segment when all of it is in the ring, a write-back staging slot is free and, for slot t = 0, an integration buffer is free. It then runs the 32 channels, bin 2p for receivers 0 to 15 and then bin 2p + 1, each as Nc/2 pairs in consecutive cycles. Segments follow without a gap when these conditions hold. The core has no flush, so an abort stops the feed at the next block boundary.

.. list-table:: Feed pipeline
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - ring read of rows n in both banks issued, hint read at a segment start
   * - 1
     - ring and hint rows registered per column group, window reads of entries n and n + Nc/2
   * - 3
     - registered ring words, window data
   * - 4
     - receiver select, 16-bit I and Q and the nibble of each sample
   * - 5
     - decode, m 2\ :sup:`min(e, 8)`
   * - 6
     - window products, u w with w = min(DWIN, 32768), or 32768 with WINDOW_EN clear
   * - 7
     - rnd(u w, 15), presented to the core

With the window off every weight is 32768, which returns the sample unchanged, so both settings share the pipeline. The window table keeps two copies of 256 entries so both reads happen in one cycle, and a write goes to both. ``dfft_seq_busy`` rises in the cycle after the start, and the first window read comes dozens of cycles later, because the whole first segment must be in the ring. A table request that ctg_seq issues in the cycle after busy rose is therefore served before the first window read.

The core is built with LOG2_MIN = 4 and LOG2_MAX = 8, and every block leaves it 255 cycles after its first pair. The output side knows the order of the blocks, so it counts pairs, channels, slots and pairs of bins itself and needs no tag through the core.

Output side
-----------

Result pair i of a channel holds bins d = rev(2i) and d + Nc/2. The Doppler scale takes three cycles: the input register, s = e - DOPPLER_SHIFT with the shift, then the rounding and sat\ :sub:`16`. A left shift is clamped at 16 and a right shift at 18, which changes no result. The scaled pair is written into the staging and enters the integration in the same cycle.

The write-back staging has one RAM per receiver, 512 words of 64 bits, used as 512 / Nc segment slots. A word holds bins d and d + Nc/2 side by side, 16-bit I and Q each, so a core pair writes one whole word and no write mask is needed. Bin d of channel (b, r) sits in the RAM of receiver r, in the half d[L-1] of the word at row s Nc + b Nc/2 + (d mod Nc/2). The write-back reads one group, bin b of record d of all 16 receivers, from one row of the 16 RAMs. Each RAM takes its own registered copy of the write, so a result lands one cycle after the scale presents it, which is before the segment-done pulse lets the group reads of its segment start. Each receiver has its own registered read enable and row, a group reaches the queue three cycles after its read is issued, and the room check of the queue counts three reads in flight. The half of the group read is picked with a one-hot pick per receiver. Groups are read for d from 0, bin 2p before 2p + 1, only while the queue behind the read has room, and pass through ctg_bfp_encoder. The even group waits in a register for the odd one, and the pair forms the record and its exponent byte. Records leave through a ``ctg_skid_buffer`` of two entries with a write and a read pointer, and the encoder is stalled only when the entry to be written is still full. A record taken at the port is popped from the buffer in the next cycle, by a register that holds the transfer, and ``dfft_cube_wb_valid`` is low in that cycle so the record is not offered twice. ``dfft_cube_wb_ready`` therefore reaches only that register and the done flop, not the buffer state that is kept for every 48 bits of the record. A record is offered at most every other cycle, which costs no throughput because a record takes two encoder groups and so is formed at most every other cycle. ctg_cube takes three write cycles for each record in any case. Map cells leave the integration queue through a buffer of the same kind. A staging slot is free again when its last group has been read.

The integration squares I and Q in one cycle, adds them in the next and adds the power to the row word in the third, A = 0 + power for the first channel of a row (t = 0, r = 0) and A + power otherwise. Each buffer holds the two rows of a pair in two banks by d[L-1], so a core pair updates both banks in one cycle. A bin of a row is updated again Nc/2 cycles later at the earliest (8 at Nc = 16), after the previous write, so the read-modify-write needs no bypass. There are three buffers. When the last channel of slot S - 1 has been added, the pair is handed to the drain, which reads row 2p + 1 and then row 2p, shifts each word by NCI_SHIFT, clamps it to 24 bits and queues the cell. The buffer is free again when its last word has been read. Accumulation and drain always use different buffers, so each RAM has one reader at a time.

Abort
-----

The unit registers ``seq_be_abort`` at the port, once for the phase control and once for each of the five parts, and acts on it from the next cycle. While the registered level is high the fetch issues no new request, the feed stops at the next block boundary, and no new group, drain read, record or cell is started. Read beats are still taken, but those that arrive from the cycle in which ``seq_be_abort`` rises until the next start are dropped behind the beat port register, and from the cycle the registered level rises the count of outstanding requests is held at zero, because ctg_cube drops every request it has not yet issued and those requests never return their last beat. A request, record or cell that is already presented stays until it is taken, as the valid/ready rule requires, so ctg_cube and ctg_cfar must keep taking them during the abort. Records and cells queued behind the two-entry output buffers are dropped. The unit stays stopped after the abort level falls, until the next start, and ``dfft_seq_idle`` rises once no request waits in the request register, no block is left in the core (a count of blocks in and out) and every queue is empty. Beats of bursts that ctg_cube issued before the abort may still arrive after the unit reports idle. ctg_seq_backend abandons the phase only once ``cube_seq_read_idle`` is high as well, so none of them reaches the next phase. Because the idle level is formed from the parts' own state, work started in the cycle the abort rises keeps it low until that work has been dropped. A start must not come in the cycle after the abort falls, which the checker asserts (ctg_seq_backend starts a phase at the earliest two cycles later).

Throughput
----------

A segment takes 32 Nc/2 = 16 Nc cycles of the feed, so the phase takes at least R S 16 Nc / 2 cycles. The feed waits only at a segment start, and none of the three conditions holds it up when memory returns a beat per cycle:

* The ring. A segment is 2 Nc mantissa beats and Nc/32 exponent beats (33 beats at Nc = 16), one eighth of its 16 Nc cycles of FFT. With at least 11 segments of look-ahead the memory latency is hidden by 11 x 16 Nc cycles of work, 45,056 cycles at Nc = 256. At S = 1 and Nc = 256 the fetch runs ahead across the bin pairs, so the pair boundary costs nothing.
* The staging. A slot is reused 512 / Nc segments later, 8,192 cycles of FFT. It is freed 16 Nc + 255 + 2 Nc + about 10 cycles after its segment started, at most 4,873 cycles at Nc = 256.
* The integration buffers. A buffer is reused three pairs later, after 48 Nc S cycles. It is freed 16 Nc S + 255 + 2 Nc + about 20 cycles after its pair started, which fits when 32 Nc S >= 2 Nc + 275. The tightest case, S = 1 and Nc = 16, has 512 cycles against 307. Two buffers would need 16 Nc S >= 2 Nc + 275, which fails at S = 1 and Nc = 16 (256 cycles against 307) and would stall the feed at every pair of that size.

The fixed fill is the fetch of the first segment (58 cycles of memory latency in the testbench and 2 Nc beats), the feed pipeline and the core (261 cycles), and the drain of the last pair and the write-back of the last segment (2 Nc each, in parallel), about 2 x 2 Nc + 350 cycles.

.. list-table:: DOPPLER cycles in the unit testbench, 58 cycles of memory latency, no back-pressure
   :header-rows: 1

   * - S
     - Nc
     - R
     - R S 16 Nc / 2
     - Measured
     - Ratio
     - 1.05 x minimum + 4,096
   * - 1
     - 256
     - 64
     - 131,072
     - 132,444
     - 1.0105
     - 141,722
   * - 12
     - 16
     - 64
     - 98,304
     - 98,709
     - 1.0041
     - 107,315
   * - 12
     - 64
     - 512 (default)
     - 3,145,728
     - 3,146,326
     - 1.0002
     - 3,307,110
   * - 1
     - 16
     - 64
     - 8,192
     - 8,597
     - 1.0494
     - 12,698
   * - 12
     - 256
     - 4
     - 98,304
     - 99,676
     - 1.0140
     - 107,315

Every run above took the minimum plus a fill of 405 to 1,372 cycles, and the feed never waited for the ring after the first segment. The testbench allows a fill of 4,096 cycles. These cases are ``budget`` and ``budget_default`` of the unit suite (``make -C dv/unit/dfft test``, figures from commit 36e2f85), and their results are compared bit for bit like every other case.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Buffer
     - Organization
     - Size
   * - corner-turn ring
     - 2 banks (loop below or from Nc/2) x 2 halves (bins 2p and 2p + 1), 1,536 x 260 bits each, with five address copies
     - 1,597,440 bits
   * - segment hints
     - 192 slots x 32 channels x 4 bits
     - 24,576 bits
   * - Doppler window
     - 2 copies, 256 x 16 bits
     - 8,192 bits
   * - write-back staging
     - 16 receivers, 512 x 64 bits each
     - 524,288 bits
   * - integration buffers
     - 3 buffers x 2 banks, 256 x 39 bits each
     - 59,904 bits
   * - queues
     - 8 groups of 512 bits, 8 cells of 45 bits
     - 4,456 bits
   * - FFT core delay lines
     - see :doc:`../fft`
     -

Every RAM goes through ``ctg_ram_1r1w`` with a registered output (READ_LATENCY 2), so arrays over 4,096 bits are tiled onto ASAP7 macros.

Timing
------

Synthesis of the unit alone, core included (Yosys, ``synth -flatten`` with the ASAP7 macro models), was used to count the loads of every flop-driven net. The staging writes and the ring rows drove every macro of their tiling, up to 2,049 loads on one flop, and the 512-bit group queue of the write-back took its read slot from one 3-bit pointer (1,028 loads). These controls are now kept as copies per RAM, per lane or per 32-bit chunk in their own ``(* keep *)`` flops, because Yosys merges equal flops otherwise. Selects that fanned out over wide words (channel lane and half, hint length, exponent nibble, group half, integration buffer and bank) are registered one-hot picks. The write-back queue is ``ctg_dfft_queue``, which keeps the stages and the cycle behaviour of ``ctg_fifo_sync`` but copies its control for every chunk. The budget cases of the unit suite measured the same DOPPLER cycles as in the table above.

.. list-table:: Flop-driven nets of ctg_dfft by load count, without the FFT core and the encoder
   :header-rows: 1

   * - Loads
     - Before
     - After
   * - above 32
     - 383
     - 599
   * - above 64
     - 111
     - 41
   * - above 128
     - 27
     - 0
   * - largest
     - 2,049 (staging write row)
     - 98 (scale input valid)

The count above 32 rose because each copy drives 30 to 64 loads. Of the 41 nets above 64 after that change, 32 were the word bit of the staging write rows at 65 loads, because the macro wrapper drove the write mask of both halves of a folded row from it (the 64-bit staging words below removed them). The others were the valids of the scale input and shift stages (98 and 71, one of them merged by Yosys with a copy), the read pointer of the map-cell FIFO (``ctg_fifo_sync``, 85 to 94), the feed valids of the window, product and rounding stages (68 to 75) and the ring write half (67). The FFT core keeps 29 nets above 64 (largest 102), and the shared encoder ``ctg_bfp_encoder`` drives its 512 mantissa selects from its exponent flops (515 loads). Neither is part of this unit's RTL. The core's input valid has 68 loads.

The unit was then synthesized alone through the OpenROAD flow scripts (``syn/run.sh synth`` with DESIGN_NAME=ctg_dfft, OpenSTA before placement, WC). At commit aa695f8 it had 2,078 failing core_clk endpoints, worst -3,502 ps: 2,062 in the write-back, where the 32-bit staging words were packed two to a macro row and one row bit drove the write mask of a whole RAM (64 to 66 macro pins), and 16 in the feed, where each read-row copy drove the address pins of 60 macros. The 64-bit staging words, the column RAMs of the ring with their own controls and the per-bank-half write data (each copy kept with ``(* keep *)``, and checked in the netlist) removed both. At commit c16f3a2 the unit has 287,913 cells, 128,511 um\ :sup:`2` and 320 macros, no failing endpoint, worst setup slack +799 ps at WC (inside the FFT core) and worst hold slack +1.8 ps at BC. The extra ring read cycle makes DOPPLER one cycle longer, 1.0491 times the FFT cycles at S = 1, Nc = 16 and R = 64. No placed timing of the unit has been run.

A unit run drives its input ports ideally, so it cannot show an input that loads many pins of the unit in the same cycle. Such inputs were changed as follows. The beat registers of the fetch load in every cycle and are used only behind the registered beat valid, so ``cube_dfft_rd_beat_valid`` drives 37 gate inputs instead of 381. The same-cycle reach of the input was still 89 pins on commit 89e4be2 (``make loads LOADS_UNIT=ctg_dfft``), through the receive position and the outstanding count, so the beat is now registered at the port. Its valid is kept in three copies, one each for the receive position, the outstanding count and the beat stage, and its data and last flag load in every cycle, so the port valid reaches three flops and every data bit one (commit 36e2f85). A beat is written into the ring a cycle later than before, which made DOPPLER two cycles longer in the budget cases. The table port is registered the same way: the request and write flags and the index and data are taken into flops before the window table, whose write stages and read control the two flags had reached (42 pins each on commit 89e4be2, one flop each on 36e2f85). A table access lands a cycle later, in the order of the requests, and a read answers 4 cycles after its request. The fetch, feed, scale, write-back and integration each start from their own registered copy of ``seq_dfft_start``, a cycle after the phase control, and see the abort raised in that cycle, as they did when a start met the level left by an aborted phase. The start port then drives the phase control and the five copies instead of the start values of about 300 flops, and DOPPLER takes one cycle more (the table above). The abort is registered once per part (see Abort), the two-entry output buffers keep ``dfft_cube_wb_ready`` and ``dfft_cfar_cell_ready`` away from the queues and the encoder, and LOG2_CHIRPS, which holds from the back end's start a cycle before ``seq_dfft_start``, is registered once for each of the fetch, the feed, the core, the scale, the write-back and the integration. NUM_SLOTS holds from the same start and is registered once for each of the fetch, the feed, the scale and the write-back, and the last pair index (from BIN_COUNT), DOPPLER_SHIFT, NCI_SHIFT and the window flag are registered once for the unit. The fetch forms a request only while its request register is empty, so ``dfft_cube_rd_req_ready`` no longer reaches the issue state. ``dfft_cube_wb_ready`` still reached 37 pins in the same cycle on commit 36e2f85, through the state that the record output buffer keeps for every group of its payload. Since commit 6ca84a6 the buffer is popped a cycle after each transfer (see Output side), so the ready reaches 2 pins. The loads of these inputs before and after are given in :doc:`../synthesis`.

We counted every input again with ``make loads LOADS_UNIT=ctg_dfft`` on commit 04e819e, whose RTL is that of e43d619, and no input reaches more than 32 flop or macro pins in the same cycle. Direct loads are the cell inputs on the net of the bit, and the reach is the flop and macro pins it reaches through gates in the same cycle.

.. list-table:: Inputs of ctg_dfft on commit 04e819e (``make loads LOADS_UNIT=ctg_dfft``)
   :header-rows: 1

   * - Input (bit with the largest reach)
     - Direct loads
     - Same-cycle reach
   * - ``dfft_cube_rd_req_ready``
     - 2
     - 21
   * - ``seq_dfft_start``
     - 15
     - 14
   * - ``seq_be_cfg[151]``
     - 3
     - 9
   * - ``seq_be_abort``
     - 5
     - 5
   * - ``dfft_cfar_cell_ready``
     - 1
     - 4
   * - ``seq_be_frame[3]``
     - 3
     - 3
   * - ``cube_dfft_rd_beat_valid``
     - 1
     - 3
   * - ``dfft_cube_wb_ready``
     - 1
     - 2
   * - ``seq_dfft_table_req``
     - 1
     - 1
   * - ``seq_dfft_table_write``
     - 1
     - 1
   * - ``seq_dfft_table_index[0]``
     - 1
     - 1
   * - ``seq_dfft_table_wdata[0]``
     - 1
     - 1
   * - ``cube_dfft_rd_beat[0]``
     - 1
     - 1

Reduced size
------------

Three parameters let a layout run shrink the unit, and the full build keeps their defaults: ``CORE_LOG2_MAX`` (the largest Nc the core is built for, 8), ``WB_QUEUE_DEPTH`` (groups queued ahead of the write-back encoder, 8) and ``NCI_QUEUE_DEPTH`` (cells queued ahead of the map buffer, 8). A core built below 8 serves runs up to its own Nc only. The queues must be deeper than the reads issued ahead of them, at least 4 and 5 entries, which elaboration checks. The lanes, the ring and the staging keep their size, because their widths follow the record format of ``ctg_pkg``.

These three parameters cannot bring the unit near 40,000 cells. On commit 36e2f85, ``make synth-unit SYNTH_UNIT=ctg_dfft SYNTH_PARAMS="CORE_LOG2_MAX 4 WB_QUEUE_DEPTH 4 NCI_QUEUE_DEPTH 5"`` gave 147,106 cells, 108,912 um\ :sup:`2` and 320 macros, with worst setup slack +964.6 ps at WC and worst hold slack +1.8 ps at BC. We synthesized the parts alone on the same commit to see where the cells are:

.. list-table:: Parts of ctg_dfft synthesized alone (``make synth-unit``)
   :header-rows: 1

   * - Module
     - Parameters
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Setup WC (ps)
     - Hold BC (ps)
   * - ``ctg_dfft_writeback``
     - QUEUE_DEPTH 4
     - 38,876
     - 23,423
     - 64
     - +1,177.4
     - +14.9
   * - ``ctg_fft_core``
     - LOG2_MIN 4, LOG2_MAX 4
     - 36,450
     - 5,081
     - 0
     - +1,123.4
     - +30.8
   * - ``ctg_window_table``
     - DEPTH 256, WIDTH 16, INDEX_W 8
     - 30,831
     - 3,893
     - 0
     - +741.7
     - +30.8
   * - ``ctg_dfft_ring``
     - 
     - 13,369
     - 69,482
     - 244
     - +1,707.2
     - +11.9
   * - ``ctg_dfft_nci``
     - QUEUE_DEPTH 5
     - 12,044
     - 4,909
     - 12
     - +569.1
     - +13.4
   * - ``ctg_dfft_feed``
     - 
     - 9,599
     - 1,258
     - 0
     - +802.6
     - +33.1
   * - ``ctg_dfft_fetch``
     - 
     - 4,778
     - 777
     - 0
     - +1,233.9
     - +35.2
   * - ``ctg_dfft_scale``
     - 
     - 3,566
     - 454
     - 0
     - +1,180.7
     - +41.2

No part fails timing, and none is above 40,000 cells, so a layout run can take the parts one at a time. The write-back is the largest because of the block-floating-point encoder and the 512-bit group queue, whose width follows the record. The two copies of the window table (4,096 bits each) are built from flops because they do not exceed the macro threshold of 4,096 bits. Sizing that table from CORE_LOG2_MAX would remove most of its cells, but the other parts alone add up to 118,682 cells.

Verification
------------

The unit suite (``dv/unit/dfft``, ``make test``) runs the unit with its bound checker and those of the FFT core, the FIFOs and the RAMs. A memory model returns beats in request order from 58 cycles after each request, and random ready levels stall requests, write-back records and cells. Each case fills a random cube in block-floating-point form (some groups quiet, about 3 % of exponents above 8), loads table 2 through the port and reads six entries back, and compares every record and every map cell bit for bit with a reference built from the arithmetic of :doc:`../backend`. The reference links the bit-true core model of ``dv/model`` for the transform and the block-floating-point encoder of the model for the records.

.. list-table::
   :header-rows: 1

   * - Case
     - Sizes and settings
   * - ``small``, ``small_seed2``
     - S = 12, Nc = 16, R = 8, window off with both shifts 0, then window on with DOPPLER_SHIFT = 5 (LOG2_CHIRPS + 1)
   * - ``wide``
     - S = 1, Nc = 256, R = 4, window off with shift 0, then window on with DOPPLER_SHIFT = 9 (LOG2_CHIRPS + 1) and NCI_SHIFT = 12
   * - ``middle``, ``middle_seed2``
     - S = 3, Nc = 64, R = 6 with the window, S = 5, Nc = 32, S = 2, Nc = 128 with NCI_SHIFT = 20, and S = 5, Nc = 16, where the shared exponent beat of an odd segment falls in the bin pair before
   * - ``saturate``
     - loud input at shift 0, saturating z and the map words
   * - ``errors``
     - 12 error beats on mantissa beats and, at Nc of 32 or more, on exponent beats
   * - ``abort``
     - aborts 40, 800, 3,000 and 12,000 cycles into a phase, each followed by a clean phase that is compared in full. The testbench checks that nothing new is presented after the abort.
   * - ``stall``
     - map cells or records taken in 2 % of cycles, at S = 1 and Nc = 16, S = 4 and Nc = 256, and S = 12 and Nc = 16, so the feed waits for integration buffers and staging slots
   * - ``budget``, ``budget_default``
     - the throughput cases above
