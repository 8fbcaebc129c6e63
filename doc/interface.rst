Interface specification
=======================

Cotinga-RSP sits between the 16 receive lanes of the MMICs and the SoC. It times every chirp of a TDM-MIMO frame on the ADC clock, drives the MMIC control lines, takes 16 lanes of 14-bit I/Q samples, and turns them into a compressed range cube. The head build streams the cube as Ethernet packets over AXI4-Stream. The full build writes it to memory through an AXI4 master. Software sees the block through an AXI4-Lite register port and one interrupt line.

This document states what is seen at the ports and registers. Unit internals and the datapath arithmetic are in :doc:`datapath` and :doc:`fft`. A rule that verification needs is given here once.

Conventions
-----------

* ADC cycle *n* is the interval that starts at rising edge *n* of ``adc_clk``. An output is "high in cycle *n*" when the value launched by edge *n* is high. An input is "high in cycle *n*" when it is high at edge *n* + 1, where it is sampled.
* Multi-byte fields in memory are little-endian. Multi-byte fields in packet headers are big-endian (network order).
* Rounding "half up" means floor(x + 1/2), done in hardware by adding half an LSB and shifting right arithmetically.
* Reserved register bits read as zero and ignore writes.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Clock
     - Frequency
     - Reset
     - Ports in the domain
   * - ``adc_clk``
     - 50 MHz
     - ``adc_rst_n``
     - ``adc_lane_i``, ``adc_lane_q``, ``time_ns``, ``sync_in``, ``sync_out``, ``mmic_*``
   * - ``core_clk``
     - 384 MHz
     - ``core_rst_n``
     - ``s_axil_*``, ``irq``, ``m_axi_*`` (full), ``m_axis_*`` (head)

Both resets are active low, asserted asynchronously and released through a two-flop reset synchronizer in their own domain. Both clocks must keep running while either reset is asserted, for at least four cycles of ``adc_clk``, because each domain clears its side of every crossing synchronously once it has seen the other side's reset.

A reset of the ADC domain alone (``adc_rst_n`` low, ``core_rst_n`` high):

* Every MMIC output goes inactive (``mmic_ramp_start``, ``mmic_tx_enable``, ``mmic_tx_phase`` and ``mmic_adc_window`` low, ``sync_out`` low) asynchronously at the assertion.
* The timing engine loses its configuration and its frame counter. After release it stays idle until software writes APPLY, which is always accepted.
* The core sees the reset within three ``core_clk`` cycles. It discards the partial chirp, cancels a pending commit (the queued APPLY too), and, if a frame was in progress, reports FRAME_ABORTED and records the frame in FRAME_STATUS with ABORTED set. Chirps already complete in the core are still delivered. In the full build the frame's cube buffer is released.
* The register port keeps working. STATUS.CONFIGURED and STATUS.RUNNING read 0 during and after the reset until the next APPLY is adopted and the engine runs. CTRL.RUN keeps its value, so an engine that adopts a configuration while RUN is 1 starts at once.
* Both crossing FIFOs are emptied and an owed closing descriptor (see Crossing backlog) is forgotten. The frame that owed it is active in the core, so it ends as aborted with every other active frame once the front end has drained. SKIPPED_CHIRPS, ERR_COUNT and FRAME_CHIRPS keep their values, so the first read after the reset sees the counts as they stood, plus the FRAME_ABORTED ends.

A reset of the core domain alone (``core_rst_n`` low, ``adc_rst_n`` high):

* The register file returns to its reset values, every core unit is cleared and the AXI and stream ports drop what is in flight, following the AXI reset rules (every VALID low while the reset is asserted and for the cycle after release).
* The ADC domain sees the reset within three ``adc_clk`` cycles, and every MMIC output is inactive within four. The timing engine drops its configuration and any pending configuration, and waits for APPLY. A configuration that crossed within three ADC cycles before the reset is never adopted.
* The frame counter and the dither are not reset by a core reset.
* Both crossing FIFOs are emptied, and the ADC side forgets an owed closing descriptor and the skipping of the frame in progress, so no descriptor, beat or marker of a frame issued before the reset reaches the core afterwards. The first access after the release sees every register at its reset value, SKIPPED_CHIRPS and FRAME_CHIRPS at 0 and FRAME_STATUS.VALID clear. No chirp is skipped while the core is in reset, because the engine is stopped.

No port accepts a transfer while the logic behind it is in reset: ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low while ``core_rst_n`` is low and in the first cycle after its synchronized release. The register port accepts an access from the second ``core_clk`` cycle after the synchronized release of ``core_rst_n``, which comes two ``core_clk`` edges after the pin rises.

Top-level ports
---------------

Both tops, ``ctg_rsp_head`` and ``ctg_rsp_full``, carry the common ports. Lane *r* of a packed lane bus occupies bits [14 *r* + 13 : 14 *r*].

.. list-table:: Common ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``adc_clk``, ``adc_rst_n``
     - in
     - 1
     - ADC clock and reset
   * - ``core_clk``, ``core_rst_n``
     - in
     - 1
     - core clock and reset
   * - ``adc_lane_i``, ``adc_lane_q``
     - in
     - 16 x 14
     - signed samples, one per ``adc_clk`` cycle
   * - ``time_ns``
     - in
     - 64
     - gPTP time in nanoseconds, synchronous to ``adc_clk``
   * - ``sync_in``
     - in
     - 1
     - cascade frame sync from a master, synchronous to ``adc_clk``
   * - ``sync_out``
     - out
     - 1
     - high in each frame start cycle when TIMING_CTRL.SYNC_OUT_EN is set
   * - ``mmic_ramp_start``
     - out
     - 1
     - high in the ramp start cycle of every chirp
   * - ``mmic_tx_enable``
     - out
     - 12
     - transmitter enables of the current slot
   * - ``mmic_tx_phase``
     - out
     - 12 x 6
     - phase codes of the current slot, transmitter *x* at bits [6 *x* + 5 : 6 *x*]
   * - ``mmic_adc_window``
     - out
     - 1
     - high while samples of the chirp are taken
   * - ``s_axil_aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data, ``awprot`` and ``arprot`` ignored
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of IRQ_STATUS and IRQ_ENABLE, registered

.. list-table:: Head build ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - AXI4-Stream handshake toward the Ethernet MAC
   * - ``m_axis_tdata``
     - out
     - 128
     - packet bytes, byte *b* of the beat at bits [8 *b* + 7 : 8 *b*], byte 0 first on the wire
   * - ``m_axis_tkeep``
     - out
     - 16
     - all ones, since every packet is a whole number of beats
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a packet

.. list-table:: Full build ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_axi_awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awlock``, ``awcache``, ``awprot``, ``awqos``, ``awvalid``, ``awready``
     - 
     - 4, 40, 8, 3, 2, 1, 4, 3, 4
     - write address channel
   * - ``m_axi_wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``
     - 
     - 256, 32
     - write data channel
   * - ``m_axi_bid``, ``bresp``, ``bvalid``, ``bready``
     - 
     - 4, 2
     - write response channel
   * - ``m_axi_arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arlock``, ``arcache``, ``arprot``, ``arqos``, ``arvalid``, ``arready``
     - 
     - 4, 40, 8, 3, 2, 1, 4, 3, 4
     - read address channel
   * - ``m_axi_rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``, ``rready``
     - 
     - 4, 256, 2
     - read data channel, ``rready`` held high

The AXI4 master uses INCR bursts, ``awcache`` = 0011, ``awprot`` = 000, ``awlock`` = 0 and ``awqos`` = 0, and the same values on the read channel. The write ID is the client number (front end 0, Doppler write-back 1, detection list 2). Every read uses ID 0, so read data returns in request order. Reads are INCR bursts of 32-byte beats (``arsize`` 5, ``arlen`` 0 to 7), at most 16 are outstanding, and ``m_axi_rready`` is held high outside reset. Each write ID has at most 64 bursts whose address has been taken and whose response has not returned. No burst crosses a 4 KB boundary.

MMIC event schedule
-------------------

The timing engine counts ADC cycles. A frame holds S slots and Nc loops, and its chirps are sent loop-major: chirp *c* = *k* S + *t* uses slot *t* = *c* mod S and loop *k*. Slot *t* names a profile *p* and the transmitter enables and phase codes. Every chirp of a frame uses the frame's FFT size N and decimation D.

The frame starts in cycle F. Every chirp of the frame uses the same dither d (see below). For chirp *c* with profile *p*:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - chirp start T\ :sub:`c`
     - T\ :sub:`0` = F, T\ :sub:`c+1` = E\ :sub:`c`
   * - ramp start R\ :sub:`c`
     - T\ :sub:`c` + IDLE\ :sub:`p` + d
   * - chirp end E\ :sub:`c`
     - R\ :sub:`c` + RAMP_LEN\ :sub:`p`
   * - ``mmic_ramp_start``
     - high in cycle R\ :sub:`c` only
   * - ``mmic_tx_enable``, ``mmic_tx_phase``
     - the slot's enables and the codes of all 12 transmitters, enabled or not, in cycles R\ :sub:`c` - TX_LEAD\ :sub:`p` to E\ :sub:`c` - 1, zero otherwise
   * - ``mmic_adc_window``
     - high in cycles R\ :sub:`c` + ADC_START\ :sub:`p` to R\ :sub:`c` + ADC_START\ :sub:`p` + N D - 1
   * - chirp timestamp
     - ``time_ns`` in cycle R\ :sub:`c`
   * - frame timestamp
     - the timestamp of chirp 0
   * - ``sync_out``
     - high in cycle F when SYNC_OUT_EN is set

The sample present on ``adc_lane_i`` and ``adc_lane_q`` in cycle *n* belongs to the chirp when ``mmic_adc_window`` is high in cycle *n*. Exactly N D input samples and N decimated samples per lane therefore belong to each chirp.

Dither
~~~~~~

One dither value is drawn per frame and used in the idle time of every chirp of that frame, so chirps are evenly spaced within a frame and the Doppler phase of a moving target is not disturbed. The value comes from a 16-bit Galois LFSR with feedback mask 0xB400, stepped as ``lsb = s & 1; s = s >> 1; if (lsb) s ^= 0xB400``. For frame number *f* the state is loaded with DITHER_SEED XOR *f*\ [15:0] (0xACE1 when that is zero), stepped 16 times, and d = *s*\ [7:0]. With DITHER_EN clear, d = 0. Two engines with the same seed and frame number therefore dither identically.

Frame starts and overrun
~~~~~~~~~~~~~~~~~~~~~~~~

A master (TIMING_CTRL.SLAVE clear) that holds a configuration starts its first frame within eight ADC cycles of the write response that sets RUN, and each next frame at F + FRAME_PERIOD. A frame takes its number, and raises FRAME_START, at its first ramp start. A frame stopped between its start cycle F and its first ramp start is not reported, and its number and dither go to the next frame. The engine never truncates a chirp. When the last chirp of a frame ends after the next programmed start (E\ :sub:`last` > F + FRAME_PERIOD), the next frame starts in cycle E\ :sub:`last` instead, the frame grid restarts from there, and a FRAME_OVERRUN event is reported. The delayed frame carries the FRAME_OVERRUN flag in its descriptors, packets and FRAME_STATUS. E\ :sub:`last` equal to F + FRAME_PERIOD is no overrun.

When RUN is cleared the engine completes the frame in progress, and a frame whose start cycle comes eight or more ADC cycles after the write response that clears RUN does not start unless RUN has been set again. When FRAME_LIMIT is non-zero the engine stops after that many frames of the run. A run starts when RUN is set, and also when the engine adopts a generation while RUN is set. RUN cleared and set again, however close the two write responses, ends the run and starts a new one, whose frames FRAME_LIMIT counts from the set. A master that holds a configuration and is not in a frame at the second response then starts a frame within eight ADC cycles of it, and a frame in progress that ends eight or more ADC cycles after that response is followed on its frame grid. RUN set and cleared again before the engine has started a frame starts one frame or none. CTRL.ABORT stops the engine at once (see Abort).

Frame numbers count every frame started since the ADC domain left reset, from 0, and are 32 bits wide.

Cascade
~~~~~~~

A slave (TIMING_CTRL.SLAVE set) ignores FRAME_PERIOD. With RUN set and a configuration held, a rising edge of ``sync_in`` (low in cycle *s* - 1, high in cycle *s*) starts a frame in cycle *s* + 2 when the slave's previous frame ends in cycle *s* + 2 or earlier (for the first frame of a run, when the slave waits in cycle *s* + 2). Other edges are ignored. A slave never reports FRAME_OVERRUN. A master with SYNC_OUT_EN set drives ``sync_out`` high in its frame start cycle, so a slave connected to it starts each frame exactly two cycles after the master. Master and slave with the same seed draw the same dither for the same frame number.

While waiting, the slave counts ADC cycles from the first cycle w in which it waits (after the run start or the end of its previous frame's last chirp). With a non-zero SYNC_TIMEOUT of T cycles, SYNC_TIMEOUT events fall in cycles w + T, w + 2T and so on, and the count restarts when the slave adopts a generation. A waiting slave is idle, so an APPLY (for example one that makes it a master) is adopted at once. When a new generation reaches a waiting slave in the ADC cycle in which a sync edge starts its frame, the order is free: the frame runs whole with one of the two generations, and when it runs with the older one the newer is adopted once that frame has ended. START_GEN and FRAME_STATUS say which, and software that needs the new generation from a given frame waits for CONFIG_APPLIED before the master starts that frame.

Configuration generations
-------------------------

Every run-time setting is a shadow register. Software writes the shadow set and then sets CTRL.APPLY. Each set that APPLY takes is a configuration generation with an 8-bit number that increments by one (wrapping) on every APPLY taken. Generation *g* is held in core bank *g* mod 2. The first APPLY after a core reset gives generation 1.

Taking an APPLY:

#. The shadow set is checked (see Valid settings). An invalid set is refused: no generation is made, the CONFIG_REFUSED error is raised and APPLY clears.
#. A valid set is copied into the bank not in use, in the cycle the APPLY is taken, and a commit begins. Shadow writes accepted before that cycle are part of the generation. Later ones are not.
#. The ADC domain copies its part as soon as the request arrives. An idle engine (stopped, never started, after ABORT, or a slave waiting for sync) adopts it at once. A running engine adopts it at its next frame boundary, and the frame that starts there is the new generation's first, in the cycle the old grid gives it. FRAME_PERIOD of the new generation applies from that frame on. The generation then travels with every chirp of the frames that use it, so a frame is processed with exactly one generation.
#. The commit completes when the engine has adopted the new generation and every chirp the engine issued under an older generation has left the front end. A chirp is issued when its descriptor is written into the descriptor FIFO, and it has left the front end when its last packet has been accepted at the stream port (head), its last write has been accepted into ctg_cube's write buffer (full), or the core has discarded it. GENERATION.COMMITTED then takes the new number, the CONFIG_APPLIED interrupt is raised and the other bank is free.

A chirp always runs with the generation its descriptor carries, in every unit of the front end, even when its descriptor still waits in the descriptor FIFO while the engine adopts a newer generation. Such a chirp holds the commit until it has left, and so does a closing descriptor still owed by the last frame of the older generation (see Crossing backlog). The engine reports an adoption to the core only once the core has read from the descriptor FIFO every descriptor written before it, and the closing descriptor owed at that point. While the core works through such a backlog, GENERATION.ENGINE therefore changes later than the adoption itself, and a commit never completes while a chirp of the older generation is still on its way. The bank of an older generation is given to no APPLY until its last chirp has left.

CTRL.APPLY reads 1 from the write until the commit completes or the APPLY is refused. An APPLY written while a commit is pending is queued and taken when the commit completes, with the shadow values of that moment. Further APPLY writes while one is queued merge into it. STATUS.COMMIT_PENDING and STATUS.APPLY_QUEUED show the two states.

An APPLY whose write response comes at least 96 core cycles before a frame boundary is adopted at that boundary by a running engine. One that comes later meets the synchronizer delay and is adopted at that boundary or at the next one. Either is correct, and START_GEN and FRAME_STATUS say which generation each frame used. A write that sets RUN and APPLY together on an idle engine holding a generation may start one frame with the old generation before the new one is adopted, so software that needs the new generation from the first frame sets RUN after CONFIG_APPLIED.

An ADC-domain reset, a core reset and ABORT each cancel a pending commit and a queued APPLY, so no APPLY can wait for ever. After a cancelled commit the engine holds the generation it last adopted (none after a reset of either domain) and both banks not holding that generation are free. When an abort completes and the engine holds a generation, LAST_TAKEN and COMMITTED take GENERATION.ENGINE, so the next APPLY is ENGINE + 1 and a number that was never adopted is given out again. An APPLY written while the ADC domain is in reset is taken when it leaves reset.

The back-end part of a bank is latched with each cube buffer when the buffer is given to a frame, so later APPLY writes never reach a frame in the back end.

Valid settings
~~~~~~~~~~~~~~

APPLY is refused unless all of the following hold:

* 1 <= NUM_SLOTS <= 12, 4 <= LOG2_CHIRPS <= 8, 7 <= LOG2_FFT <= 10, DECIM <= 2.
* BIN_COUNT is even and at least 2, and FIRST_BIN + BIN_COUNT <= N.
* For every profile named by slots 0 to NUM_SLOTS - 1: IDLE >= 16, TX_LEAD <= IDLE, and ADC_START + N D <= RAMP_LEN.
* FRAME_PERIOD >= 1.
* SYNC_TIMEOUT is 0 or at least 2.
* TAPER_LEN <= 16.
* Head build: 1 <= PACKET_PAIRS <= 64.
* Full build with BACKEND.ENABLE and AOA_CTRL.ENABLE set: AZ_COUNT >= 1, EL_COUNT >= 1 and AZ_COUNT x EL_COUNT <= 512.
* Full build with BACKEND.ENABLE set: DOPPLER_SHIFT <= LOG2_CHIRPS + 1, 1 <= M <= 1,024, RANGE_MODE off or Tr >= 1 with Gr + Tr <= 16 and BIN_COUNT >= 2 (Gr + Tr) + 1, DOPPLER_MODE 0 to 4 and, when not off, Td >= 1 with Gd + Td <= 16 and 2 (Gd + Td) + 1 <= Nc, and in OS mode 1 <= OS_RANK <= 2 Td.

Abort
~~~~~

Writing CTRL.ABORT = 1 clears RUN, cancels a pending commit and a queued APPLY, stops the timing engine within four ADC cycles with every MMIC output inactive, and reports FRAME_ABORTED when a frame was in progress. The core front end discards chirps not yet delivered. The stream port completes a packet it has begun and sends no more. The AXI master issues no new writes and waits for every outstanding response. CTRL.ABORT and STATUS.ABORT_BUSY read 1 until all of this is done and the crossing has been emptied as described below. An APPLY written while the abort is in progress (or in the same write as ABORT) is taken when the abort completes. The engine keeps the generation it had adopted and runs again when RUN is set. RUN written while the abort is in progress is kept, and the run starts once the abort has completed. A RUN bit in the same write as ABORT is not kept: RUN reads 0 after that write, and software sets it again to run after the abort. An ABORT written while ABORT_BUSY reads 1 joins the abort in progress and does not prolong it. Like the first, it clears RUN and cancels a queued APPLY (an APPLY in the same write is queued and taken when the abort completes). A second ABORT that arrives after the first has completed starts an abort of its own, and either way the engine is stopped with RUN clear once ABORT_BUSY reads 0. RUN written at any time after ABORT_BUSY reads 0 starts a run exactly as on an idle engine that was never aborted.

The abort empties both crossing FIFOs of the aborted run before it completes:

* In the ADC domain, from the first cycle in which the stopped engine holds every MMIC output inactive, an owed closing descriptor, an owed closing beat and every owed marker are forgotten. No beat of a chirp whose sample window opened before that cycle is written from that cycle on, including samples still in the decimation filters. From that cycle the ADC side writes nothing into either FIFO until the engine issues the first ramp start of a new frame, which needs RUN after the abort has completed.
* In the core, from the ABORT write until the abort completes, every descriptor and every beat read from the two FIFOs is discarded, and a chirp that interference mitigation has open is dropped.
* The abort completes only after the ADC domain has reported the stop, and while both FIFOs and the input registers of interference mitigation are empty. An ADC-domain reset seen by the core counts as that report, because the reset stops the engine too. An abort in progress when ``adc_rst_n`` is asserted, or written while it is low, therefore completes without waiting for the release, and every frame it ends is reported as aborted once.

The first descriptor that reaches the core after ABORT_BUSY falls is therefore that of the first ``mmic_ramp_start`` after ABORT_BUSY reads 0, and it is paired only with beats of that chirp's own sample window. No beat, closing beat or marker of the aborted run is ever paired with a descriptor of the next run. The cut tail of the interrupted chirp and the forgotten closing beats and markers raise no FIFO_OVERFLOW. Chirps that the stop prevents are never issued and do not count in SKIPPED_CHIRPS.

Register map
------------

All registers are 32 bits wide at word-aligned byte addresses. Byte strobes are honoured on read-write registers. A write-1-to-clear (W1C) or write-1 command bit acts only where its byte strobe is set, and a write-1 register reads 0. In the head build the fields marked (full) in CTRL, IRQ_STATUS and IRQ_ENABLE are reserved. An access to an address not in the map, or to a register of a unit that the build does not contain, gets DECERR. An access refused by a busy table owner gets SLVERR. A write to a read-only register gets OKAY and changes nothing, apart from ERR_COUNT and SKIPPED_CHIRPS, which a write clears. The port performs one access at a time. While it is idle it takes AW and W independently, in either order and any number of cycles apart, and a write arrives when the later of the two has been taken. A read arrives when its AR has been taken. AR is not taken while part of a write is held, so accesses are performed in the order they arrived, and when a read and a write arrive in the same cycle the write is performed first. An access is handed to the register map in the cycle after it arrives, or, when another access goes first, in the cycle after that access's response has been accepted. From the cycle after an access is handed to the register map until its response (B or R) has been accepted, no AW, W or AR is taken, so at most one response waits at a time and responses come in arrival order.

.. list-table:: Control and status
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x43544731
     - block identifier
   * - 0x004
     - BUILD
     - RO
     - 0x0000_0100 (head), 0x0000_0101 (full)
     - [0] FULL, [15:8] VERSION
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] RUN, [1] APPLY (write 1), [2] ABORT (write 1), [3] CUBE_HOLD (full), [4] BACKEND_PAUSE (full)
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] RUNNING, [1] COMMIT_PENDING, [2] APPLY_QUEUED, [3] ABORT_BUSY, [4] CONFIGURED, [5] FRAME_ACTIVE
   * - 0x010
     - GENERATION
     - RO
     - 0
     - [7:0] LAST_TAKEN, [15:8] COMMITTED, [23:16] ENGINE
   * - 0x014
     - IRQ_STATUS
     - W1C
     - 0
     - [0] FRAME_START, [1] FRAME_DONE, [2] DETECTIONS (full), [3] CONFIG_APPLIED, [4] ERROR
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x01C
     - ERR_STATUS
     - W1C
     - 0
     - [0] CHIRP_OVERRUN, [1] FIFO_OVERFLOW, [2] FRAME_OVERRUN, [3] FRAME_DROPPED, [4] FRAME_ABORTED, [5] AXI_ERROR, [6] LIST_OVERFLOW, [7] CONFIG_REFUSED, [8] SYNC_TIMEOUT
   * - 0x020 + 4 *e*
     - ERR_COUNT[*e*]
     - RO, write clears
     - 0
     - [15:0] saturating count of error *e* (bit *e* of ERR_STATUS), *e* = 0 to 8
   * - 0x048
     - AXI_ERR_INFO
     - RO
     - 0
     - [1:0] client, [3:2] response, of the first AXI error after AXI_ERROR was last clear, the write error when a write and a read error come in the same cycle (full)
   * - 0x04C
     - SKIPPED_CHIRPS
     - RO, write clears
     - 0
     - [31:0] saturating count of chirps skipped at the descriptor crossing (see Crossing backlog)
   * - 0x050
     - FRAME_STATUS
     - RO
     - 0
     - last finished frame: [7:0] GEN, [8] BUFFER (1 = B), [9] CHIRP_OVERRUN, [10] FRAME_OVERRUN, [11] BAD, [12] DROPPED, [13] ABORTED, [14] IFM_HIT, [15] VALID
   * - 0x054
     - FRAME_NUMBER
     - RO
     - 0
     - number of the last finished frame
   * - 0x058, 0x05C
     - FRAME_TIME_LO, _HI
     - RO
     - 0
     - timestamp of the last finished frame
   * - 0x060
     - START_NUMBER
     - RO
     - 0
     - number of the frame of the last FRAME_START interrupt
   * - 0x064
     - START_GEN
     - RO
     - 0
     - [7:0] generation of that frame
   * - 0x068
     - ACQ_CYCLES
     - RO
     - 0
     - core cycles from the last finished frame's FRAME_START event to its end
   * - 0x06C
     - FRAME_CHIRPS
     - RO
     - 0
     - chirps of the last finished frame delivered with: [15:0] NO_BUFFER, [31:16] SAMPLES_LOST
   * - 0x070
     - TABLE_ADDR
     - RW
     - 0
     - [15:0] INDEX, [23:16] TABLE
   * - 0x074
     - TABLE_DATA
     - RW
     - 
     - table word at INDEX, then INDEX increments
   * - 0x080 + 4 *r*
     - IFM_HITS[*r*]
     - RO
     - 0
     - [15:0] interference hits of lane *r* in the last finished frame, saturating
   * - 0x0C0
     - CUBE_RELEASE
     - W1
     - 0
     - [0] release A, [1] release B (full)
   * - 0x0C4
     - CUBE_STATUS
     - RO
     - 0
     - [0] A held, [1] B held, [2] A writing, [3] B writing (full)
   * - 0x0C8
     - BE_STATUS
     - RO
     - 0
     - [1:0] PHASE (0 idle, 1 DOPPLER, 2 AOA, 3 LIST), [4] BUFFER (1 = B) of the frame in the back end, [8] A queued, [9] B queued (full)
   * - 0x0CC
     - DOPPLER_CYCLES
     - RO
     - 0
     - core cycles of the DOPPLER phase of the last list written (full)
   * - 0x0D0
     - AOA_CYCLES
     - RO
     - 0
     - core cycles of its AOA phase (full)
   * - 0x0D4
     - LIST_CYCLES
     - RO
     - 0
     - core cycles of its LIST phase (full)
   * - 0x0D8
     - LATENCY_CYCLES
     - RO
     - 0
     - core cycles from the cycle after the frame's last sample beat enters interference mitigation to its DETECTIONS event (full)
   * - 0x0DC
     - LIST_FRAME
     - RO
     - 0
     - frame number of the last list written (full)
   * - 0x0E0
     - LIST_COUNT
     - RO
     - 0
     - [10:0] detections in the last list written (full)
   * - 0x0E4
     - LIST_OVERWRITES
     - RO
     - 0
     - [18:0] detections of that frame overwritten in the full list (full)

.. list-table:: Shadowed configuration (read back the shadow value)
   :header-rows: 1

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x100
     - FRAME_SIZE
     - 0x0109060C
     - [3:0] NUM_SLOTS, [11:8] LOG2_CHIRPS, [19:16] LOG2_FFT, [25:24] DECIM (0, 1, 2 for D = 1, 2, 4)
   * - 0x104
     - FRAME_PERIOD
     - 2,500,000
     - ADC cycles from frame start to frame start
   * - 0x108
     - FRAME_LIMIT
     - 0
     - frames per run, 0 for no limit
   * - 0x10C
     - TIMING_CTRL
     - 0xACE10004
     - [0] DITHER_EN, [1] SLAVE, [2] SYNC_OUT_EN, [31:16] DITHER_SEED
   * - 0x110
     - SYNC_TIMEOUT
     - 5,000,000
     - ADC cycles, 0 disables
   * - 0x120 + 16 *p*
     - PROFILE[*p*].IDLE
     - 200
     - [15:0] idle cycles before dither
   * - 0x124 + 16 *p*
     - PROFILE[*p*].RAMP_LEN
     - 1025
     - [15:0] ramp cycles
   * - 0x128 + 16 *p*
     - PROFILE[*p*].ADC_START
     - 1
     - [15:0] window offset from ramp start
   * - 0x12C + 16 *p*
     - PROFILE[*p*].TX_LEAD
     - 10
     - [15:0] transmitter lead before ramp start
   * - 0x160 + 16 *t*
     - SLOT[*t*].CTRL
     - 1 << *t*
     - [11:0] TX_EN, [17:16] PROFILE
   * - 0x164 + 16 *t*
     - SLOT[*t*].PHASE_A
     - 0
     - codes of transmitters 0 to 4, transmitter *x* at [6 *x* + 5 : 6 *x*]
   * - 0x168 + 16 *t*
     - SLOT[*t*].PHASE_B
     - 0
     - transmitters 5 to 9 at [6 (*x* - 5) + 5 : 6 (*x* - 5)]
   * - 0x16C + 16 *t*
     - SLOT[*t*].PHASE_C
     - 0
     - transmitters 10 and 11 at [6 (*x* - 10) + 5 : 6 (*x* - 10)]
   * - 0x220
     - ADC_CTRL
     - 0x00000A00
     - [1:0] DC_MODE (0 off, 1 programmed, 2 estimate), [12:8] DC_SHIFT
   * - 0x240 + 4 *r*
     - DC_OFFSET[*r*]
     - 0
     - [15:0] I offset, [31:16] Q offset, signed, on the 16-bit scale
   * - 0x280
     - IFM_CTRL
     - 0x08024060
     - [0] ENABLE, [7:4] AVG_SHIFT, [15:8] FACTOR (unsigned, 4 fraction bits), [19:16] GUARD, [28:24] TAPER_LEN
   * - 0x284
     - IFM_MIN
     - 256
     - [15:0] minimum envelope threshold
   * - 0x290
     - RANGE_CTRL
     - 0x00000090
     - [0] WINDOW_EN, [7:4] RANGE_SHIFT
   * - 0x294
     - RANGE_SEL
     - 0x02000000
     - [9:0] FIRST_BIN, [26:16] BIN_COUNT
   * - 0x2A0, 0x2A4
     - OUT_DST_LO, _HI
     - 0
     - destination MAC, [31:0] and [47:32] (head)
   * - 0x2A8, 0x2AC
     - OUT_SRC_LO, _HI
     - 0
     - source MAC (head)
   * - 0x2B0
     - OUT_ETHERTYPE
     - 0x88B5
     - [15:0] (head)
   * - 0x2B4
     - OUT_PAIRS
     - 16
     - [6:0] PACKET_PAIRS, bin pairs per packet (head)
   * - 0x2C0, 0x2C4
     - CUBE_A_MANT
     - 0x00_0000_0000
     - mantissa plane base of buffer A, low word then [7:0] of the high word, bits [11:0] read 0 (full)
   * - 0x2C8, 0x2CC
     - CUBE_A_EXP
     - 0x00_0800_0000
     - exponent plane base of buffer A (full)
   * - 0x2D0, 0x2D4
     - CUBE_B_MANT
     - 0x00_1000_0000
     - mantissa plane base of buffer B (full)
   * - 0x2D8, 0x2DC
     - CUBE_B_EXP
     - 0x00_1800_0000
     - exponent plane base of buffer B (full)
   * - 0x300
     - BACKEND
     - 0
     - [0] ENABLE: frames written to the cube go through the back end (full)
   * - 0x304
     - DOPPLER_CTRL
     - 0x000A0500
     - [0] WINDOW_EN, [11:8] DOPPLER_SHIFT (0 to LOG2_CHIRPS + 1), [20:16] NCI_SHIFT (full)
   * - 0x310
     - CFAR_CTRL
     - 0x00000111
     - [1:0] RANGE_MODE (0 off, 1 CA, 2 GO, 3 SO), [6:4] DOPPLER_MODE (0 off, 1 CA, 2 GO, 3 SO, 4 OS), [13:8] OS_RANK (full)
   * - 0x314
     - CFAR_RANGE
     - 0x00000802
     - [4:0] GUARD (Gr), [12:8] TRAIN (Tr) (full)
   * - 0x318
     - CFAR_DOPPLER
     - 0x00000402
     - [4:0] GUARD (Gd), [12:8] TRAIN (Td) (full)
   * - 0x31C
     - CFAR_SCALE
     - 0x08000800
     - [15:0] RANGE_SCALE, [31:16] DOPPLER_SCALE, unsigned with 8 fraction bits (full)
   * - 0x320
     - LIST_DEPTH
     - 1,024
     - [10:0] M, list entries kept, 1 to 1,024 (full)
   * - 0x328, 0x32C
     - LIST_A_BASE
     - 0x00_2000_0000
     - detection-list base for frames in cube buffer A, low word then [7:0] of the high word, bits [4:0] read 0 (full)
   * - 0x330, 0x334
     - LIST_B_BASE
     - 0x00_2010_0000
     - detection-list base for frames in cube buffer B (full)
   * - 0x340
     - AOA_CTRL
     - 0x00001700
     - [0] ENABLE: angles are estimated in the AOA phase, [12:8] BEAM_SHIFT (full)
   * - 0x344
     - AOA_GRID
     - 0x00080020
     - [9:0] AZ_COUNT, [25:16] EL_COUNT, with AZ_COUNT x EL_COUNT steering vectors (full)

STATUS.RUNNING is set while the engine runs a frame or waits for its next start (a slave waiting for sync included), so it reads 0 after a FRAME_LIMIT stop. STATUS.CONFIGURED is set while the engine holds an adopted generation. STATUS.FRAME_ACTIVE is set from a FRAME_START event until that frame finishes in the core. GENERATION.ENGINE is the generation the engine last adopted, as the core last saw it.

Collisions on one register
~~~~~~~~~~~~~~~~~~~~~~~~~~

* A W1C write and an event that sets the same status bit in the same cycle leave the bit set.
* A write to ERR_COUNT[*e*] and an event of the same error in the same cycle leave the count at 1. Two events of one error in the same cycle (a write error and a read error of the full build) count two, and leave it at 2 when they meet a write.
* APPLY written while a commit is pending or an abort is in progress is queued. ABORT and APPLY in one write perform the abort and then take the APPLY.
* A CUBE_RELEASE of a buffer that is not held has no effect. Clearing CTRL.CUBE_HOLD releases every buffer kept after its frame was done (after its back end ended, when the back end runs). CUBE_RELEASE and CUBE_HOLD act only on that software hold, never on a buffer that the front end is writing or that the back end holds or has queued. A CUBE_RELEASE in the cycle a frame or its back end ends acts on the hold as it stood before that cycle. So does a CTRL write in that cycle: a CUBE_HOLD set by it does not keep that buffer, which goes free, and a CUBE_HOLD cleared by it keeps the buffer and then frees it in the next cycle.
* A write to ERR_COUNT or SKIPPED_CHIRPS with at least one strobe set clears it, and a skipped chirp in the same cycle leaves SKIPPED_CHIRPS at 1. TABLE_DATA writes the whole table word whatever the strobes: bits [15:0] for tables 0 to 3 and 7, bits [31:0] for tables 4 to 6.
* The register port performs one access at a time in arrival order, so a shadow write and an APPLY are ordered by their write responses.

Interrupts and errors
---------------------

Every interrupt and error is set by an event. IRQ_STATUS and ERR_STATUS bits are sticky until software writes 1 to them. ``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. Each error event also sets IRQ_STATUS.ERROR and increments its ERR_COUNT, so an error that repeats every frame is counted every frame even while its status bit stays set.

.. list-table::
   :header-rows: 1

   * - Event
     - Raised when
   * - FRAME_START
     - the engine issues the first ramp start of a frame. START_NUMBER and START_GEN are updated.
   * - FRAME_DONE
     - head: the last packet of the frame's last chirp is accepted at the stream port. Full: the last write response of the frame returns. FRAME_STATUS, FRAME_NUMBER, FRAME_TIME and ACQ_CYCLES are updated first.
   * - CONFIG_APPLIED
     - a commit completes.
   * - CHIRP_OVERRUN
     - a chirp reaches the range FFT with no free chirp buffer half (the chirp is flagged NO_BUFFER), or arrives with fewer or more than N samples (flagged SAMPLES_LOST). It is counted once per chirp, which can carry both flags.
   * - FIFO_OVERFLOW
     - a chirp loses at least one sample beat at its crossing FIFO (counted once per chirp), or a frame skips chirps at the descriptor crossing (counted once per frame, at its first skipped chirp). See Crossing backlog.
   * - FRAME_OVERRUN
     - a frame start is delayed by its predecessor's last chirp.
   * - FRAME_DROPPED
     - a frame is skipped whole at the descriptor crossing (see Crossing backlog), and nothing of it is written or sent. In the full build it is also raised when a frame takes its number (at its first ramp start) while its cube buffer is held. That frame's chirps still cross and pass the front end, where they are skipped or flagged like any chirp, and none is written.
   * - FRAME_ABORTED
     - a frame ends without its last chirp being delivered because of ABORT or an ADC-domain reset. It is counted once per frame.
   * - AXI_ERROR
     - full: a write response or a read beat is SLVERR or DECERR. The frame is carried to its end and marked BAD, and its list header carries the BAD flag. AXI_ERR_INFO names the client (0 front end, 1 Doppler fetch or write-back, 2 detection list, 3 angle fetch).
   * - DETECTIONS
     - full: the write response of a frame's list header returns. The LIST_* and \*_CYCLES registers are updated first.
   * - LIST_OVERFLOW
     - full: a frame's detection list overwrote at least one entry. Counted once per frame.
   * - CONFIG_REFUSED
     - an APPLY finds an invalid shadow set, or a busy owner refuses a table access.
   * - SYNC_TIMEOUT
     - a waiting slave sees no sync for SYNC_TIMEOUT cycles.

A frame ends as done, dropped or aborted. FRAME_STATUS, FRAME_NUMBER, FRAME_TIME and FRAME_CHIRPS are updated at each end, and VALID is set. Frames that end in the same core cycle are recorded one per cycle, and each raises its own event. A done frame goes first, then a frame ended at a frame start (dropped, or in the head build aborted at the start of the frame two numbers later), then the frames ended by an abort or an ADC-domain reset in a free order. The four registers always describe one frame, the one recorded last, so a read can miss a frame recorded a cycle before, and software that must account for every frame counts FRAME_DROPPED and FRAME_ABORTED in ERR_COUNT. A dropped frame is recorded when it starts, with only GEN, BUFFER, DROPPED and VALID set and FRAME_CHIRPS 0. In the head build BUFFER reads 0. FRAME_DONE is raised only for a done frame, including one marked BAD, CHIRP_OVERRUN or FRAME_OVERRUN. FRAME_CHIRPS counts the frame's chirps delivered before its end (for the head build, whose last packet was accepted) by their NO_BUFFER and SAMPLES_LOST flags.

Indirect table port
-------------------

Tables are written and read through TABLE_ADDR and TABLE_DATA. Each accepted access to TABLE_DATA moves INDEX on by one. Tables are not shadowed. An access while the owning engine is busy is refused with SLVERR and raises CONFIG_REFUSED, and INDEX does not move. A refused access leaves the table as it was, so no chirp or phase uses a mix of old and new words. The range FFT and ctg_ifm report busy up to two core cycles after a chirp starts, so an access in those cycles is still accepted. Its write lands before that chirp first reads the table, and an accepted write to table 0 or 1 is therefore used by every chirp that starts in or after the cycle of the access. The back end counts as in DOPPLER from the cycle in which it takes a queued frame to the cycle in which DOPPLER ends, and as in AOA from that cycle to the cycle in which AOA ends, both included, so an access in a boundary cycle is refused.

.. list-table::
   :header-rows: 1

   * - TABLE
     - Contents
     - Entries
     - Owner busy while
   * - 0
     - range window, [15:0] unsigned with 32768 for unity (see :doc:`fft`), not reset, so it must be loaded before WINDOW_EN is set
     - 1,024
     - the range FFT transforms a chirp with WINDOW_EN set
   * - 1
     - interference taper, [15:0] unsigned with 32768 for unity (see :doc:`datapath`)
     - 16
     - ctg_ifm is inside a chirp with ENABLE set
   * - 2
     - Doppler window, [15:0] unsigned with 32768 for unity, entry k for loop k at every Nc (see :doc:`backend`), not reset (full)
     - 256
     - the back end is in its DOPPLER phase
   * - 3
     - CFAR range weights, [15:0] unsigned with 16 fraction bits, entry j - 1 for lagging position j and 16 + j - 1 for leading position j (see :doc:`backend`), not reset (full)
     - 32
     - the back end is in its DOPPLER phase
   * - 4
     - channel calibration, entry v for virtual channel v = 16 t + r, [15:0] I and [31:16] Q, signed with 14 fraction bits, not reset (full)
     - 192
     - the back end is in its AOA phase
   * - 5
     - steering vectors 0 to 255, entry 192 a + v, [15:0] I and [31:16] Q, signed with 15 fraction bits, not reset (full)
     - 49,152
     - the back end is in its AOA phase
   * - 6
     - steering vectors 256 to 511, entry 192 (a - 256) + v, as table 5 (full)
     - 49,152
     - the back end is in its AOA phase
   * - 7
     - TDM phase step of slot t, [15:0] unsigned in turns with 16 fraction bits, not reset (full)
     - 12
     - the back end is in its AOA phase

Tables 0 to 3 and 7 hold 16-bit words: a write takes TABLE_DATA bits [15:0] and a read returns them in [15:0]. Tables 4 to 6 hold 32-bit words and take every bit.

An INDEX beyond the table's entries or an unknown TABLE gets SLVERR, leaves INDEX as it was and raises no error.

Front-end output
----------------

Chirps leave the front end in the order they were sent. For each chirp the range bins FIRST_BIN to FIRST_BIN + BIN_COUNT - 1 are delivered as R / 2 records, record *p* holding bins FIRST_BIN + 2 *p* and FIRST_BIN + 2 *p* + 1. The record and exponent-byte formats are in :doc:`datapath`.

Crossing backlog
~~~~~~~~~~~~~~~~

Every chirp crosses into the core as one descriptor, written at its ramp start, and one group of sample beats from a first to a last beat. The two crossing FIFOs hold four descriptors and 16 beats, and the ADC side never waits for them. When the core falls behind, for example during a long stall of the stream port or of the memory writes, the ADC side sheds whole chirps at the descriptor FIFO and the tails of chirps at the beat FIFO. Descriptors and beats therefore stay paired, a chirp never carries another chirp's samples, and every frame ends.

At the descriptor FIFO:

* At the first ramp start of a frame, the frame is skipped whole when the FIFO is full or a closing descriptor is still owed. The frame takes its number and raises FRAME_START, and then ends at once as dropped (FRAME_DROPPED). In the full build it does not take its cube buffer.
* At a later ramp start of a frame that is not skipped, a descriptor that finds the FIFO full is refused. That chirp and every later chirp of the frame are skipped, and the frame is owed a closing descriptor.
* The closing descriptor is the refused chirp's own descriptor (frame, loop, slot, profile, timestamp, generation and FRAME_OVERRUN) marked as the last chirp of the frame. It is written as soon as the FIFO has room, ahead of any later descriptor. At most one is owed at a time, because a frame that starts while one is owed is skipped whole.
* The ADC side writes no beat and no marker for a skipped chirp.
* In the core the closing descriptor becomes a chirp of one zero sample. It reaches the range FFT with one sample instead of N, so it is flagged CHIRP_OVERRUN and SAMPLES_LOST, every bin is zero, and it is delivered under the refused chirp's loop and slot as the last chirp of the frame. The frame then ends as done on the normal path, with CHIRP_OVERRUN in FRAME_STATUS.
* Skipped chirps are never delivered. In the full build their records and exponent bytes are not written and keep what the buffer held, and in the head build no packet is sent for them.
* Every skipped chirp increments SKIPPED_CHIRPS at its ramp start. FIFO_OVERFLOW is raised once for each frame that skips chirps, at its first skipped chirp.

At the beat FIFO:

* A chirp that loses at least one sample beat raises FIFO_OVERFLOW once and is still carried with its descriptor. Its beats from the first lost one on are not written, and one zero beat closes it in their place, or stands for the whole chirp as a marker when its first beat is lost. It reaches the range FFT with fewer than N samples and is flagged CHIRP_OVERRUN and SAMPLES_LOST. With K beats written before the first lost one, the range input is the chirp's first K samples followed by zeros (the closing beat is sample K and is zero). A marker gives K = 0.
* Owed closing beats and markers go ahead of new beats as soon as the FIFO has room. A chirp owed a marker still has its descriptor waiting to be paired, so no more than six are owed at any time.

A chirp of one zero sample, a marker or a closing descriptor, leaves the interference running averages unchanged (see :doc:`datapath`).

ABORT and a reset of either domain forget an owed closing descriptor, as described under Clocks and resets and Abort, and the frame that owed it ends as aborted (ADC-domain reset, ABORT) or is forgotten with the rest of the core (core reset). ABORT also forgets owed closing beats and markers, and it completes only once both FIFOs are empty, so nothing of the aborted run crosses after it.

In the head build the core follows two frames at a time. A frame that is still waiting for its last chirp when the frame two numbers later starts, and that later frame is not dropped, ends as aborted at that start (FRAME_ABORTED), and packets of its remaining chirps are still sent. In the full build the later frame is dropped instead, because the earlier frame still holds the same cube buffer.

Stream packets (head build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each chirp is sent as ceil((R / 2) / PACKET_PAIRS) packets in record order. Every packet but the last of a chirp holds PACKET_PAIRS records. A packet with P records has 48 + 16 ceil(P / 16) + 64 P bytes:

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 5
     - destination MAC (OUT_DST, byte 0 = bits [47:40])
   * - 6 to 11
     - source MAC (OUT_SRC)
   * - 12, 13
     - EtherType (OUT_ETHERTYPE)
   * - 14
     - header version, 1
   * - 15
     - flags: [0] CHIRP_OVERRUN, [1] IFM_HIT, [2] first packet of the chirp, [3] last packet of the chirp, [4] first chirp of the frame, [5] last chirp of the frame, [6] FRAME_OVERRUN, [7] SAMPLES_LOST
   * - 16 to 19
     - frame number
   * - 20, 21
     - loop index *k*
   * - 22
     - TX slot *t*
   * - 23
     - profile
   * - 24 to 31
     - chirp timestamp
   * - 32, 33
     - first range bin of the packet, FIRST_BIN + 2 *p* of its first record
   * - 34, 35
     - range bins in the packet, 2 P
   * - 36
     - generation
   * - 37
     - packet index within the chirp, modulo 256
   * - 38, 39
     - BIN_COUNT of the chirp
   * - 40
     - flags: [0] NO_BUFFER, [7:1] zero
   * - 41 to 47
     - zero
   * - 48 to 48 + P - 1
     - exponent bytes of the records, in record order
   * - up to 48 + 16 ceil(P / 16) - 1
     - zero padding
   * - then 64 P bytes
     - the records, in record order

The packet buffer holds at least 32 KB, which rides out a 20 us ``m_axis_tready`` stall once per chirp at the default sizes. A packet is sent only once it is complete in the buffer, and ``m_axis_tvalid`` never falls inside a packet. When the buffer is full the front end waits, and a chirp that then finds no free range-FFT buffer half is reported as CHIRP_OVERRUN and flagged NO_BUFFER.

Cube writes (full build)
~~~~~~~~~~~~~~~~~~~~~~~~

Frame *f* uses cube buffer A when *f* is even and B when it is odd. If that buffer is held, the frame is dropped. Within a buffer, with S slots, Nc loops and bin pair *p*:

* record (*p*, *t*, *k*) is written at MANT + ((*p* S + *t*) Nc + *k*) 64 as one INCR burst of two 32-byte beats (``awsize`` 5, ``awlen`` 1, all strobes set);
* its exponent byte is written at EXP + (*p* S + *t*) Nc + *k* as one single-beat write (``awsize`` 0, ``awlen`` 0) whose data byte sits on byte lane *a* mod 32 and whose only strobe bit is bit *a* mod 32, *a* being the byte address.

The order of these writes is free. Every record and exponent byte of a frame is written exactly once, except those of chirps skipped at the descriptor crossing, which are not written (see Crossing backlog). The write buffer of 64 KB rides out a 20 us stall of the write channels once per chirp at the default sizes, also when the stall falls at a random point of each chirp period.

A buffer is free or held. A held buffer has one owner at a time: the front end while its frame writes it (CUBE_STATUS shows it writing), the back end while its frame is queued or in a phase, or software while it is kept under CTRL.CUBE_HOLD. The owner changes only at the events below.

.. list-table::
   :header-rows: 1

   * - Event
     - Buffer
     - Change
   * - A frame takes its number, is not skipped whole and finds its buffer free
     - the frame's
     - free to writing
   * - The frame's last front-end write response returns, with BACKEND.ENABLE clear in the frame's generation or during an abort
     - the frame's
     - writing to kept while CUBE_HOLD is set, else to free
   * - The same with BACKEND.ENABLE set and no abort in progress
     - the frame's
     - writing to queued
   * - DETECTIONS is raised
     - the frame's in LIST
     - back end to kept while CUBE_HOLD is set, else to free
   * - ABORT discards the back end of a frame, at once when it is queued and once the back end has drained when it is in a phase
     - the frame's
     - back end to kept while CUBE_HOLD is set, else to free
   * - The frame ends as aborted
     - the frame's
     - writing to free, whatever CUBE_HOLD
   * - CUBE_RELEASE with the buffer's bit set, or CUBE_HOLD cleared
     - a kept buffer
     - kept to free
   * - ``core_rst_n``
     - both
     - free

A frame ends as aborted when it was writing at an ABORT or at the entry into an ADC-domain reset, or took its buffer while either was in progress, and the front end has since drained without its last write response returning. The front end has drained at the end of the abort, or, with no abort in progress, once the core front end is idle with every front-end write answered. An ADC-domain reset touches no buffer of the back end or of software. A dropped frame takes no buffer and changes no owner. A frame that takes its number in the core cycle in which its buffer is freed (DETECTIONS, the end of the frame two numbers earlier, CUBE_RELEASE, CUBE_HOLD cleared, or ABORT discarding a queued frame) finds the buffer as it stood before that cycle, held, and is dropped. The front end therefore never writes a buffer that the back end or software holds, and a frame reaches the back end only after its last front-end write response.

Back end (full build)
---------------------

With BACKEND.ENABLE set in a frame's generation, a frame that ends as done is queued for the back end when its last front-end write response returns, marked BAD or not. Aborted and dropped frames are not queued. The back end takes queued frames one at a time in the order they were done, and runs three phases on each: DOPPLER, AOA and LIST. The back-end part of the configuration (BACKEND, DOPPLER_CTRL, CFAR_*, LIST_*, AOA_CTRL, AOA_GRID, FRAME_SIZE, RANGE_SEL and the buffer bases) is latched with the cube buffer when the frame takes it, so a later APPLY never reaches a frame in the back end. The arithmetic is defined in :doc:`backend`.

.. list-table::
   :header-rows: 1

   * - Phase
     - Memory traffic
     - Ends when
   * - DOPPLER
     - reads every segment (p, t) of both planes, bin pairs p = R/2 - 1 down to 0 and slots t = 0 to S - 1 within a pair; writes every record (p, t, d) and its exponent byte back in place (client 1)
     - CFAR has tested the last cell of the map and every write-back response has returned
   * - AOA
     - with AOA_CTRL.ENABLE set, for each detection in list order, one 32-byte beat of record (p, t, d) for each slot t (the half that holds the detection's bin) and once each exponent-plane beat that holds one of its S exponent bytes (angle fetch). At Nc of 64 and more these are S single beats. At Nc = 32 they are S consecutive beats, and at Nc = 16, where a beat holds the bytes of two segments, ceil(S / 2) consecutive beats, read as one request from the beat of slot 0 after the mantissa beat of slot 0. With ENABLE clear, none.
     - every detection has its angle fields (with ENABLE clear, at once, and the fields stay zero)
   * - LIST
     - writes the detection records, then the list header (client 2)
     - the header's write response returns, which raises DETECTIONS

Back-end writes never delay front-end writes: the front end has priority at every burst, and a back-end client whose writes are stalled waits, which slows only its phase. Back-end reads give way to front-end writes too. While the front-end write buffer holds more than 64 records (4 KB), no new read request of the Doppler or angle fetch is taken, and bursts of a request already taken still go out. The read of segment (p, t) covers the Nc records of the mantissa plane from MANT + ((p S + t) Nc) 64 and the exponent-plane beats that hold its Nc exponent bytes from EXP + (p S + t) Nc. The order of reads within the phase is free, and reads of later segments may be in flight while earlier ones are transformed. Write-back records and exponent bytes use the same bursts as the front end, and their order is free. No read of the Doppler fetch is issued after the write-back of a byte it delivers. An exponent-plane beat can also carry bytes of a segment already written back, which the Doppler fetch does not use. The angle fetch reads only after every write-back response of the frame has returned. Each cube byte is written exactly once by the front end, skipped chirps aside, and once by the write-back of a frame.

The detection list of a frame in buffer A is written at LIST_A_BASE, and of a frame in buffer B at LIST_B_BASE. Record n (n = 0 to COUNT - 1) is written at BASE + 32 + 32 n, and the header at BASE as one 32-byte beat after every record's write response has returned. Records may be written in any order and in INCR bursts of up to eight beats that never cross a 4 KB boundary. The records are the kept detections in scan order (see :doc:`backend`), farthest first. Bytes are little-endian.

.. list-table:: Detection record
   :header-rows: 1

   * - Bytes
     - Field
   * - 0, 1
     - range bin, FIRST_BIN + i
   * - 2, 3
     - Doppler bin d, 0 to Nc - 1
   * - 4 to 6
     - CUT power, the RD map word
   * - 7
     - flags: [0] leading range side dropped at the map edge, [1] lagging range side dropped, both 0 when the range arm is off
   * - 8 to 11
     - CFAR estimate: the Doppler arm's when that arm is on, else the range arm's, else 0
   * - 12, 13
     - azimuth index of the peak beam
   * - 14, 15
     - elevation index of the peak beam
   * - 16 to 19
     - peak beam power
   * - 20 to 22
     - power of the azimuth neighbour az - 1, shifted right by 8
   * - 23 to 25
     - power of the azimuth neighbour az + 1, shifted right by 8
   * - 26 to 28
     - power of the elevation neighbour el - 1, shifted right by 8
   * - 29 to 31
     - power of the elevation neighbour el + 1, shifted right by 8

Bytes 12 to 31 are zero when AOA_CTRL.ENABLE is clear. The angle arithmetic is in :doc:`backend`.

.. list-table:: List header
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 3
     - frame number
   * - 4 to 11
     - frame timestamp
   * - 12, 13
     - COUNT, records in the list (at most M)
   * - 14
     - generation
   * - 15
     - status: [0] BAD, [1] CHIRP_OVERRUN, [2] FRAME_OVERRUN, [3] LIST_OVERFLOW
   * - 16 to 19
     - detections overwritten in the full list
   * - 20, 21
     - FIRST_BIN
   * - 22, 23
     - BIN_COUNT
   * - 24
     - NUM_SLOTS
   * - 25
     - LOG2_CHIRPS
   * - 26 to 31
     - zero

BAD is set when any write response or read beat of the frame, in the front end or the back end up to the last record write, was SLVERR or DECERR. The data of a read beat with SLVERR or DECERR is taken as zero, for the Doppler fetch and the angle fetch alike, so the frame's transform, map, list and angle fields are formed with zeros in place of the beat's 32 bytes. The frame's buffer leaves the back end when DETECTIONS is raised (see Cube writes). A frame done while the back end is busy waits in the queue with its buffer held, so with both buffers held the next frame is dropped.

CTRL.ABORT in a back-end phase stops new reads and writes. No read or write address is first presented later than five core cycles after the write response of ABORT unless it waits at the port for the slave to take or answer earlier traffic. At most one read and 11 write addresses, all already queued at the port, are first presented after that response. The abort completes every write burst whose address was issued before the abort with all its beats (a list header included), waits for every outstanding response, and discards the back end of the frame in progress and of a queued frame. A frame whose last chirp has left the front end is not in progress for the abort: it ends as done when its last write response returns, and when that happens while the abort is in progress it is not queued. DETECTIONS is not raised and the LIST_* and \*_CYCLES registers keep their values, even when a list header write issued before the abort completes, and the buffers are released as at the end of a back end. A core reset clears the back end with the rest of the core. An ADC-domain reset does not touch a frame that is already in the back end or queued. While the back end drains for an abort it stays in the phase it was in: BE_STATUS.PHASE reads that phase and accesses to the phase's tables are refused until the frame is discarded, and PHASE then reads 0, before ABORT_BUSY falls. After an abort or a core reset in LIST the list memory can hold a mix of two frames' records under an older header, so software takes a list only after its DETECTIONS event (LIST_FRAME names the frame).

Tables 4 to 7 are not latched with a buffer, and their contents depend on S, Nc and the slot map of the frame (the phase steps and the channel order). Software that changes those settings while frames flow clears RUN, waits until BE_STATUS shows PHASE 0 with nothing queued, loads the tables, then applies the new generation and sets RUN.

CTRL.BACKEND_PAUSE (not shadowed) keeps queued frames out of DOPPLER while it is set. The frame in progress completes, and BE_STATUS.PHASE then reads 0. Software that changes tables 2 to 7 while frames are flowing sets BACKEND_PAUSE, waits for PHASE 0, writes the tables and clears it, because a table serves every frame whose phase starts after the write and the gap between two frames' phases can be too short for a table load. A pause set in the cycle in which a queued frame enters DOPPLER lets that frame through, and the frame completes like any frame in progress. The write response of BACKEND_PAUSE therefore does not mean that no phase runs, and software waits for PHASE 0. Frames done while the pause is set stay queued with their buffers held, so a long pause drops frames.

* The list header of frame n is written before any record of a later frame, because the back end takes one frame at a time.
* A frame that is dropped ends at its start as dropped. An ADC-domain reset or ABORT later in that frame's time raises no FRAME_ABORTED for it.
* The cube addresses of a buffer (bases, S and Nc) stay those of the frame that took it until the buffer is released. A dropped frame never changes them.
* A table 4 to 7 access while the back end is in AOA is refused with SLVERR, and so is a table 2 or 3 access while it is in DOPPLER. Otherwise the access is accepted, and every phase that starts after it uses the new values, the AOA phase of the frame in DOPPLER included.
* A BACKEND.ENABLE change applies from the first frame of the generation that carries it.
