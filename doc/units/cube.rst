ctg_cube
========

ctg_cube is the memory port of the full build, a 256-bit AXI4 master with 40-bit addresses. It takes the compressed records of the front end into a 64 KB write buffer and writes them to the range cube. In the back end it reads cube segments for the Doppler unit and detection beats for the angle unit, writes the Doppler records back in place, and forwards the bursts of the detection-list writer. Everything runs on ``core_clk``.

Ports
-----

Pulses toward ctg_seq come from flops, and the AXI address, write-data and read-data payloads come from registers. The handshake outputs are small functions of flops. The abort levels, the buffer settings, the buffer owners and the chirp status are registered at the port before any use, and the record, write-back and Doppler request ports each meet a two-entry input buffer. On the AXI side the address and write-data channels leave through two-entry output buffers, and the read data and the write response are registered at the port (see AXI port stages). Pulses are one cycle wide.

.. list-table:: Clock, reset and sequencer
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``clk``
     - in
     - 1
     - ``core_clk``
   * - ``rst_n``
     - in
     - 1
     - core reset, already through the core-domain reset synchronizer
   * - ``seq_fe_flush``, ``seq_fe_abort``
     - in
     - 1
     - front-end flush level and the abort that caused it. Records are discarded only while both are high.
   * - ``seq_cube_buffer``
     - in
     - ``ctg_cube_cfg_t`` [2]
     - configuration latched for buffer A (index 0) and B (1). Buffer *b* uses ``num_slots``, ``log2_chirps``, ``mant_base[b]`` and ``exp_base[b]`` of entry *b*. It must stay stable until the buffer's frame is done.
   * - ``seq_cube_owner``
     - in
     - ``ctg_cube_owner_t`` [2]
     - the frame that took buffer A (index 0) and B (1), by number and generation, with ``writing`` set while it writes the buffer. An entry must name its frame before the frame's first chirp status arrives.
   * - ``seq_cube_drop``, ``seq_cube_drop_frame``, ``seq_cube_drop_gen``
     - in
     - 1 pulse, 32, 8
     - the frame of that number and generation is dropped. Read by ``ctg_cube_checker`` only.
   * - ``seq_cube_committed``
     - in
     - 8
     - GENERATION.COMMITTED, with which ``ctg_cube_checker`` forgets older drops
   * - ``seq_be_abort``
     - in
     - 1
     - abort of a back-end phase: no new read or write-back burst is started
   * - ``cube_seq_chirp_done``
     - out
     - 1 pulse
     - the last record of a chirp was accepted into the write buffer, or discarded because its frame does not write the buffer (a dropped frame)
   * - ``cube_seq_chirp_drop``
     - out
     - 1 pulse
     - a chirp was discarded by an abort
   * - ``cube_seq_chirp``
     - out
     - ``ctg_chirp_t``
     - status of that chirp, valid with either pulse
   * - ``cube_seq_frame_done``, ``cube_seq_frame``
     - out
     - 1 pulse, 32
     - the last write response of the frame returned
   * - ``cube_seq_idle``
     - out
     - 1
     - no front-end chirp is open, the write buffer and channel queues are empty and no front-end response is outstanding
   * - ``cube_seq_write_idle``
     - out
     - 4
     - bit *c*: client *c* has nothing queued inside ctg_cube and no burst without its response. Bit 0 is registered. Bits 1 and 2 are formed from flops without a further register, so each is low from the cycle after the client's first transfer is taken.
   * - ``cube_seq_read_idle``
     - out
     - 1
     - no read request is held and no read burst is outstanding, formed from flops
   * - ``cube_seq_axi_read_error``, ``cube_seq_axi_read_error_client``, ``cube_seq_axi_read_error_resp``
     - out
     - 1 pulse, ``ctg_client_e``, ``ctg_axi_resp_e``
     - a read beat was SLVERR or DECERR, client 1 (Doppler fetch) or 3 (angle fetch)
   * - ``cube_seq_axi_error``
     - out
     - 1 pulse
     - a write response was SLVERR or DECERR, of any client
   * - ``cube_seq_axi_error_client``, ``cube_seq_axi_error_resp``
     - out
     - ``ctg_client_e``, ``ctg_axi_resp_e``
     - BID and BRESP of that response, valid with the pulse and held until the next error
   * - ``cube_seq_axi_error_buffer``
     - out
     - 1
     - cube buffer of that write when the client is the front end, else 0

.. list-table:: Front-end records
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``bfp_cube_chirp_valid``, ``bfp_cube_chirp_ready``
     - in, out
     - 1
     - chirp status handshake, one status before the first record of each chirp
   * - ``bfp_cube_chirp``
     - in
     - ``ctg_chirp_t``
     - the frame number selects the buffer (bit 0), slot and loop give *t* and *k*
   * - ``bfp_cube_record_valid``, ``bfp_cube_record_ready``
     - in, out
     - 1
     - record handshake
   * - ``bfp_cube_record``
     - in
     - ``ctg_record_t``
     - R / 2 records per chirp with pair numbers 0 upwards, ``last`` on the final one

.. list-table:: Back-end clients
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``dfft_cube_rd_req_valid``, ``dfft_cube_rd_req_ready``, ``dfft_cube_rd_req``
     - in, out, in
     - ``ctg_cube_rd_req_t``
     - read request by cube indices, taken one per cycle when the request pipeline moves
   * - ``cube_dfft_rd_beat_valid``, ``cube_dfft_rd_beat``
     - out
     - ``ctg_cube_rd_beat_t``
     - read beats in request order, two cycles after RVALID, ``last`` on the last beat of a request, data zero on an error beat
   * - ``aoa_cube_rd_req_valid``, ``aoa_cube_rd_req_ready``, ``aoa_cube_rd_req``, ``cube_aoa_rd_beat_valid``, ``cube_aoa_rd_beat``
     - 
     - as the Doppler fetch
     - angle fetch, read client 3. A Doppler request offered in the same cycle goes first.
   * - ``dfft_cube_wb_valid``, ``dfft_cube_wb_ready``, ``dfft_cube_wb``
     - in, out, in
     - ``ctg_cube_wb_t``
     - Doppler record (p, t, d) and its exponent byte
   * - ``out_cube_list_aw_valid``, ``out_cube_list_aw_ready``, ``out_cube_list_aw``
     - in, out, in
     - ``ctg_cube_list_aw_t``
     - list burst address and length, at most eight beats, never across 4 KB
   * - ``out_cube_list_w_valid``, ``out_cube_list_w_ready``, ``out_cube_list_w``
     - in, out, in
     - ``ctg_cube_list_w_t``
     - list burst beats, all strobes set

.. list-table:: AXI4 master
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_axi_aw*``
     - 
     - as in the interface specification
     - ``awid`` is the client (0 front end, 1 Doppler write-back, 2 list). ``awburst`` INCR, ``awcache`` 0011, ``awlock``, ``awprot`` and ``awqos`` 0.
   * - ``m_axi_w*``
     - 
     - 256, 32, 1
     - write data, strobes and last
   * - ``m_axi_b*``
     - 
     - 4, 2
     - ``bready`` is high from the first cycle after reset
   * - ``m_axi_ar*``
     - 
     - as in the interface specification
     - ``arid`` 0, ``arsize`` 5, ``arlen`` 0 to 7, INCR
   * - ``m_axi_r*``
     - 
     - 4, 256, 2
     - ``rready`` high from the first cycle after reset

Operation
---------

A chirp status is registered in a one-entry slot whenever the slot is empty, and it leaves the slot when no chirp is open, so the next status waits there while the records of the previous chirp arrive. It fixes the buffer *b* (bit 0 of the frame number), the start index t Nc + k and the step S Nc of that chirp, both formed with shifts because Nc is a power of two. Each record takes the current index and adds the step, so record *p* gets (p S + t) Nc + k without a multiplier. The record, its exponent byte, the 21-bit index, the buffer bit and a frame-last mark (last record of the last chirp of a frame) go into the write buffer as one 543-bit entry. The chirp is reported done in the cycle after its last record enters the buffer.

The write buffer is a first-word-fall-through FIFO of 1,024 entries on a one-read one-write RAM, so it holds four default chirps of records (64 KB of mantissas) with their exponents. The depth is set by the random stall case below. The issue stage pops one entry at a time, adds the index to the plane bases (index times 64 for the mantissa plane) and produces, in this order:

* the record burst: address MANT + 64 index, ``awlen`` 1, ``awsize`` 5, two beats with every strobe set, record bytes 0 to 31 first;
* the exponent write: address EXP + index, ``awlen`` 0, ``awsize`` 0, one beat with the exponent byte on every lane and only strobe EXP[4:0] set.

Address and data leave through separate four-entry flop queues toward the write arbiter, so a record costs three data cycles and the address channel runs ahead. With no backpressure the buffer drains one record every three cycles (measured 3.02 cycles per record in the drain test). The queues hand over their head in the cycle after a push. A RAM-based queue with a read stage there cost two data cycles per record and halved the drain rate.

Responses
~~~~~~~~~

The front end writes with one ID, so its responses return in issue order. A tag queue of 64 entries keeps the buffer bit and the frame-last mark of each front-end burst, and a front-end burst is granted only while the tag queue has room. At most 64 front-end bursts are therefore outstanding. The frame-last mark sits on the exponent write of the frame's last record, which is the last front-end burst of the frame, so ``cube_seq_frame_done`` follows its response. An error response is reported with its client and response, and for the front end with the buffer from the tag. The write still counts as returned.

Each client has an 8-bit count of bursts granted and not yet answered, indexed by ID. The write-back is granted while fewer than 50 of its bursts are open and the list while fewer than 60 are, so with what their queues, input buffer and intake stages can hold neither client ever has more than 64 bursts taken and not answered. ``cube_seq_write_idle`` is formed from these counts and the client's queues. No angle writes exist in this release, so bit 3 stays high.

Write arbiter
~~~~~~~~~~~~~

Three clients share the write channels: the front end (ID 0), the Doppler write-back (ID 1) and the detection list (ID 2). The arbiter grants one burst per cycle at most, with fixed priority front end, write-back, list, and only while the address buffer has a free entry. A grant moves the burst into the two-entry address buffer in front of AWVALID and puts its client into a four-entry order queue, and the data beats are then taken from the head client's data queue into the two-entry data buffer in front of WVALID until WLAST. Beats therefore follow address order and bursts never interleave. Because the order entry is made at the grant, the data of a burst is offered whether or not its address has been taken, so a slave that waits for WVALID before AWREADY cannot lock the port.

Write-back records take the same shapes as front-end records. A record first enters a two-entry input buffer (see Input buffers), then an intake of two stages forms the index ((p S + t) Nc + d), the product p S in the first stage and the shifts and adds in the second, and a second instance of the issue stage makes the record burst and the strobed exponent beat into the write-back queues. The list writer's address and data go into queues of their own, and its beats get every strobe. Every flop queue of the unit loads the free entry at its write pointer in every cycle and moves only its pointer and level on a push, so a valid offered to a queue reaches a few flops. The writer must not hold an address back until its data is taken.

Read path
~~~~~~~~~

A read request names a buffer, a plane, a place (p, t, k) and a number of beats. Three stages form the address: the product p S, the record index, and the plane base plus 64 index + 32 ``half`` (mantissa plane) or the index rounded down to a beat (exponent plane). A splitter then cuts the request into INCR bursts of at most eight beats, each ending at or before the next 4 KB boundary, and loads them into the two-entry address buffer in front of ARVALID one per cycle. At most 16 read bursts are outstanding, counted from their issue into the address buffer until their last beat leaves the read-data port register. A burst may issue at the limit in the cycle in which the last beat of another leaves that register, so a place is handed on without a lost cycle and a fetch that always has work keeps all 16 in use. A 17-entry queue marks the client and the last burst of each request, the extra entry taking the push of that cycle before the ended burst's entry leaves. RREADY is high outside reset. Each beat goes to the client two cycles after it arrives, with ``last`` on the last beat of its request. An error beat carries ``error`` and zero data and raises ``cube_seq_read_error``, and the phase carries on. While the write buffer holds more than 64 records (``FE_BACKLOG_RECORDS``, registered level), ctg_cube holds the ready of both fetch ports low, so a memory that serves reads first leaves the front end its bandwidth to drain a backlog. A Doppler request taken before the backlog rose waits in the input buffer until it has cleared. The angle fetch shares the path, since the two fetches never run in the same phase. A Doppler request offered in the same cycle as an angle request goes first, each request carries its client through the pipeline and the last-burst queue, and each beat goes to the client of its request.

Input buffers
~~~~~~~~~~~~~

The intakes of front-end records, write-back records and Doppler read requests form their ready from the stages behind them. Each of these ports therefore meets a ``ctg_skid_buffer`` of two entries first, whose ready and valid come from its entry flags. The free entry at the write pointer loads the port's data in every cycle, so the port's valid reaches only the flags and the pointer. The buffer keeps its flags and pointers once per group of data bits, and each group takes the valid through a gate of its own, so the valid reaches three flop pins per group, four where an abort also clears the buffer. The record buffer (531 bits) takes groups of 64 bits and the write-back buffer (542 bits) groups of 80 bits, so the record valid reaches 9 groups and the write-back valid 7, and each reaches fewer than 32 flops. The request buffer keeps the default of 48 bits. The producer is held back only while both entries are full, so a steady stream still passes at one transfer per cycle, one cycle later than before. The buffers count in the idle levels (the record buffer in ``cube_seq_idle``, the write-back buffer in bit 1 of ``cube_seq_write_idle``, the request buffer in ``cube_seq_read_idle``). The write-back and request buffers are emptied by the registered abort (see Abort and resets). The angle fetch's requests go straight to the read path, whose first stage loads whenever it can take a request.

Dropped frames
~~~~~~~~~~~~~~

A chirp is written only while its own frame writes its buffer. ctg_seq names the frame that took each buffer on ``seq_cube_owner`` (number and generation, latched at the take) with ``writing`` set until the frame ends, and the intake compares the chirp's number and generation with the entry of its buffer when the chirp opens. A chirp that does not match is still taken, its records are accepted and thrown away, and it is reported with ``cube_seq_chirp_done``. A dropped frame never takes its buffer, so nothing of it is written and it gets no ``cube_seq_frame_done``.

The rule needs no list of dropped frames, so it holds in any order of arrival and for any number of dropped frames in flight. Chirps of an earlier frame of the buffer can still arrive after a later frame was dropped (a write stall backs the front end up across frame starts), and chirps of two dropped frames of one buffer can be in flight together. A chirp of a dropped frame that arrives after a later frame took the buffer does not match that frame either. Chirps that meet a buffer kept for the back end or software are skipped as well, since no frame writes it.

A frame takes its buffer at its first ramp start, long before its first chirp reaches the intake, and keeps it until its last front-end write response returns or, when it is aborted, until the front end has drained. The entry therefore names the frame for every one of its chirps. Frame numbers restart from 0 after an ADC-domain reset, but the engine then holds no configuration and needs an APPLY, so a frame of the new run carries a newer generation than any frame of the old run. The owners are registered once at the port, and the 40-bit compare is formed from that register and the chirp slot in the cycle the chirp opens.

ctg_seq also sends a drop notice (``seq_cube_drop``) for every frame dropped on a held buffer. The unit does not use it. ``ctg_cube_checker`` remembers the last four drops of each buffer, each until GENERATION.COMMITTED is newer than its generation, and checks against them that no record of a dropped frame enters the write buffer.

Abort and resets
~~~~~~~~~~~~~~~~

While ``seq_fe_flush`` and ``seq_fe_abort`` are both high, front-end records are accepted and discarded, the open chirp is reported with ``cube_seq_chirp_drop`` at its last record, and the write buffer is cleared. The record in the issue stage is completed, both its bursts and all three data beats, so no address is left without its data. Up to four bursts can therefore still appear after the abort begins. The unit then waits for every outstanding response and raises ``cube_seq_idle``. A flush without the abort (an ADC-domain reset) changes nothing here, because complete chirps must still be written.

Both abort levels are registered at the port, once for each block they clear, so every block acts in the cycle after the level rises or falls, the same cycle as the back-end units. A record or request taken in the cycle the level rises is therefore dropped a cycle later, and ``cube_seq_idle``, ``cube_seq_read_idle`` and ``cube_seq_write_idle`` are formed from the blocks' own state, so they stay low until the work taken in that cycle has been dropped or answered. For the same reason a request or write-back record first offered in the cycle after ``seq_be_abort`` falls would still be dropped. The back-end units are halted until their next start then, which comes two cycles later at the earliest, and the checker asserts that nothing new is offered in that cycle.

While ``seq_be_abort`` is high the read pipeline, the splitter and the input buffers of write-back records and Doppler requests are emptied, new read requests and write-back records are taken and dropped, and no read burst is started. A burst already in the address buffer stays there until it is taken, and every outstanding read still returns its beats to the client. The write-back record in the issue stage completes its bursts, so no address is left without its data. List bursts already taken are written.

A core reset clears every flop. AWVALID, WVALID and ARVALID are low while ``rst_n`` is low and in the first cycle after release, and the chirp and record readies and ``bready`` stay low for that cycle too. Writes in flight are lost with the interconnect, which shares the reset.

Timing
~~~~~~

The abort levels are registered once per block they clear (three copies of the front-end level, five of ``seq_be_abort``). The chirp status and its valid load only the slot. The buffer settings change only when a frame takes its buffer, thousands of cycles before its first record or back-end request, so they are registered too: the chirp count and slot count once for the record intake, the write-back intake and the read path each, and the plane bases once. Each of these inputs then reaches at most three flops in the same cycle. The record, write-back and Doppler request valids reach only their input buffers, the list valids only their queue pointers and levels, and the angle request valid the first stage's valid flop, and the drop notice is registered. The AXI inputs are taken at the port stages below.

No stage holds more than one multiply or one wide add. The chirp start index is a shift and a 21-bit add, the per-record index one 21-bit add, and each plane address one 40-bit add from registered operands. On the read and write-back paths the 9 x 4 product p S has a stage of its own, the index a stage of its own, and the plane address a 40-bit add from flops. The splitter's next address is a 40-bit add from its own flops. The write buffer output is registered in the FIFO before the issue stage uses it. The burst issue sees only flops: the address buffer's free entry, the order queue and the read count.

AXI port stages
~~~~~~~~~~~~~~~

Every AXI input is registered or buffered inside the unit before it reaches the queues, the tags, the counts or the burst issue:

* The address channels leave through a ``ctg_skid_buffer`` of two entries each. AWREADY and ARREADY move only its entry flags and pointers, and the grant and the splitter see a free entry that comes from flops. A burst reaches AWVALID or ARVALID in the cycle after its grant or issue, with no added latency.
* Write data leaves through a ``ctg_skid_buffer`` of two entries in the arbiter, like the address channels, so WREADY moves only the buffer's state, kept once per 48 data bits, and never a data enable. A beat reaches WVALID in the cycle after it is taken from its client's queue, one cycle later than before, and a steady stream still passes at one beat per cycle.
* The read beat (RVALID, RDATA, RRESP, RLAST) is registered at the port. The data flops load in every cycle, so RVALID reaches one flop. The beat then passes the existing beat stage, so it reaches the client two cycles after RVALID, one more than before.
* The write response (BVALID, BID, BRESP) is registered the same way, so a response reaches the counts, the tag queue and the error and frame-done events a cycle later than before, and ``cube_seq_frame_done`` follows the last front-end response by two cycles.

RREADY and BREADY stay high outside reset, because every stage behind the port registers takes a beat or a response in every cycle. Nothing is dropped, repeated or reordered by the stages. They are plain queues of one or two entries, and the read count, the outstanding counts and the idle levels include what they hold.

The loads of every input bit were counted with ``make loads LOADS_UNIT=ctg_cube`` (same-cycle reach in flop and macro pins of the flattened generic netlist), before the stages on commit 89e4be2 and after them on commit 36e2f85, with ``m_axi_wready`` counted again once the write data went through the shared ``ctg_skid_buffer`` (15 pins with the earlier hand-written entries):

.. list-table::
   :header-rows: 1

   * - Input
     - Reach before
     - Reach after
   * - ``m_axi_rvalid``
     - 639
     - 1
   * - ``m_axi_rlast``
     - 376
     - 1
   * - ``m_axi_arready``
     - 365
     - 3
   * - ``m_axi_awready``
     - 294
     - 6
   * - ``m_axi_rresp``
     - 262
     - 1
   * - ``m_axi_bvalid``
     - 239
     - 1
   * - ``m_axi_bid``
     - 235
     - 1
   * - ``m_axi_wready``
     - 20
     - 21
   * - ``m_axi_bresp``
     - 7
     - 1

On commit 8f6c0b4 the record and write-back valids still reached 36 and 48 pins, through the state that their ``ctg_skid_buffer`` kept for every 48 bits of its wide payload. With 64-bit and 80-bit groups (commit e43d619) they reach 27 and 28 pins. We counted every input again with ``make loads LOADS_UNIT=ctg_cube`` on commit 78cac6d, and no input reaches more than 32 flop or macro pins in the same cycle. Every figure is that of commit 04e819e (RTL of e43d619) but for the sequencer inputs of the dropped frames: each bit of ``seq_cube_owner`` meets its port register alone, and the drop notice and ``seq_cube_committed``, which reached 1 and 4 pins before, are read by the bound checker only. Direct loads are the cell inputs on the net of the bit, and the reach is the flop and macro pins it reaches through gates in the same cycle. ``m_axi_rid`` has no load, because every read uses ID 0.

.. list-table:: Inputs of ctg_cube on commit 78cac6d (``make loads LOADS_UNIT=ctg_cube``)
   :header-rows: 1

   * - Input (bit with the largest reach)
     - Direct loads
     - Same-cycle reach
   * - ``dfft_cube_wb_valid``
     - 1
     - 28
   * - ``bfp_cube_record_valid``
     - 1
     - 27
   * - ``m_axi_wready``
     - 7
     - 21
   * - ``aoa_cube_rd_req[33]``
     - 1
     - 14
   * - ``out_cube_list_aw_valid``
     - 1
     - 7
   * - ``out_cube_list_w_valid``
     - 1
     - 7
   * - ``m_axi_awready``
     - 2
     - 6
   * - ``seq_be_abort``
     - 5
     - 5
   * - ``out_cube_list_aw[0]``
     - 4
     - 4
   * - ``out_cube_list_w[0]``
     - 4
     - 4
   * - ``dfft_cube_rd_req_valid``
     - 1
     - 4
   * - ``seq_cube_buffer[171]``
     - 3
     - 3
   * - ``seq_fe_flush``
     - 1
     - 3
   * - ``seq_fe_abort``
     - 1
     - 3
   * - ``m_axi_arready``
     - 1
     - 3
   * - ``bfp_cube_record[0]``
     - 2
     - 2
   * - ``dfft_cube_rd_req[0]``
     - 2
     - 2
   * - ``dfft_cube_wb[0]``
     - 2
     - 2
   * - ``aoa_cube_rd_req_valid``
     - 1
     - 2
   * - ``seq_cube_owner[0]``
     - 1
     - 1
   * - ``bfp_cube_chirp_valid``
     - 1
     - 1
   * - ``bfp_cube_chirp[0]``
     - 1
     - 1
   * - ``m_axi_bid[0]``
     - 1
     - 1
   * - ``m_axi_bresp[0]``
     - 1
     - 1
   * - ``m_axi_bvalid``
     - 1
     - 1
   * - ``m_axi_rdata[0]``
     - 1
     - 1
   * - ``m_axi_rresp[0]``
     - 1
     - 1
   * - ``m_axi_rlast``
     - 1
     - 1
   * - ``m_axi_rvalid``
     - 1
     - 1
   * - ``seq_cube_drop``, ``seq_cube_drop_frame[0]``, ``seq_cube_drop_gen[0]``, ``seq_cube_committed[0]``
     - 0
     - 0
   * - ``m_axi_rid[0]``
     - 0
     - 0

Reduced size
~~~~~~~~~~~~

Three parameters let a layout run shrink the unit, and the full build keeps their defaults: ``BUFFER_DEPTH`` (entries of the write buffer, 1,024), ``CHANNEL_DEPTH`` (entries of each flop queue toward the arbiter, 4) and ``TAG_DEPTH`` (front-end bursts in flight, 64). Every block stays in. A smaller buffer rides out a shorter write stall, and with ``BUFFER_DEPTH`` at 64 or less the front-end backlog never holds reads back. Shallower queues slow the drain and fewer tags allow fewer front-end bursts in flight, so a reduced unit is meant for layout only. A typical run is ``make pnr PNR_UNIT=ctg_cube PNR_PARAMS="CHANNEL_DEPTH 1 TAG_DEPTH 8 BUFFER_DEPTH 64"``.

With the AXI port stages in place, ``make synth-unit SYNTH_UNIT=ctg_cube SYNTH_PARAMS="CHANNEL_DEPTH 1 TAG_DEPTH 8 BUFFER_DEPTH 64"`` on commit 36e2f85 gave the figures below. The same run on commit a9c213f, before the port stages, had 34,220 cells.

.. list-table::
   :header-rows: 1

   * - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Worst setup, core_clk WC (ps)
     - Worst hold, core_clk BC (ps)
   * - 37,721
     - 7,843
     - 9 (``fakeregfile_64x64``)
     - +1,091.0
     - +1.3

Write stalls
~~~~~~~~~~~~

At the default sizes a chirp period is 9,408 core cycles and a chirp makes 256 records, which need 768 data cycles. A 20 us stall takes 7,680 cycles of each period. With the stall at a random point of each period, neighbouring stalls can join into one of up to about 40 us, and joins can chain over several periods. A queue model of this case (``make -C dv/unit/cube stall-model``: records every 16 cycles from the start of each period, one record drained every three unstalled cycles) over 5,000 default frames gave a backlog above 512 records in every frame, most often 768 to 831, above 1,024 in 4 frames and at most 1,224. The old buffer of 512 entries could not ride this out. With 1,024 entries the buffer covers all but the rarest frames, and the range FFT's transpose halves, which hold about two more chirps before a chirp buffer overruns, cover the rest of the modelled cases. A longer joined stall can still back-pressure the range FFT.

The unit test ``default_stall_random`` draws a new stall point in every period and requires that the record source never waits. It passed on 8 of 8 seeds, and on 16 of 16 further seeds (``make stall-random-sweep``), with the 1,024-entry buffer and four-entry queues, the record source never waiting. With the earlier two-stage RAM queues (drain one record per six cycles) two of four seeds waited up to 4,417 cycles.


Verification
------------

``make -C dv/unit/cube test`` builds a C++ Verilator testbench with assertions on (``ctg_cube_checker`` bound through ``rtl/sva/ctg_cube_bind.sv``). Its AXI memory model checks every burst against the cube layout written from the interface specification, counts every byte per address and fails on a second write, a wrong value, a write outside the frame's planes, a strobe outside the transfer, a wrong WLAST or a burst crossing 4 KB. Each frame gets planes of its own, so every byte of the run must be written exactly once. Responses return 8 to 47 cycles after the data, in order.

.. list-table::
   :header-rows: 1

   * - Test
     - Geometry (S, Nc, R)
     - What it adds
   * - small
     - 2, 16, 8
     - eight frames, frame 3 dropped, SLVERR and DECERR on chosen responses, AXI ready at 60 %
   * - medium
     - 3, 32, 64
     - odd slot count, frame 1 dropped, record source held back by a busy write port
   * - abort
     - 2, 16, 8
     - abort in frame 2 with bursts in flight, later frames written exactly once
   * - reset
     - 2, 16, 8
     - core reset in frame 2 while responses are outstanding, later frames written exactly once
   * - default_stall, default_stall_late
     - 12, 64, 512
     - one default frame at a 9,408-cycle chirp period with records every 16 cycles and a 7,680-cycle (20 us) stall of both write channels once per chirp, starting 0 or 5,000 cycles into the period. The record source must never wait.
   * - default_stall_random
     - 12, 64, 512
     - as default_stall with a new random stall point in every period, so stalls can join
   * - angle_read
     - 3, 64, 128
     - the read case through the angle-fetch port: beats and errors must reach client 3
   * - read
     - 3, 64, 128
     - 120 read requests of 1 to 512 beats on both planes and buffers, read latency 20 to 119 cycles, ready at 70 %, about 5 % of bursts with one SLVERR or DECERR beat. Every beat's address (from its data), ``last`` flag, error flag and zeroed data is checked, and every burst's length, alignment and 4 KB boundary.
   * - read_abort
     - 3, 64, 128
     - abort with at least eight reads outstanding. No new burst may start under it, every outstanding read must drain, and a second batch of requests is then read exactly. List bursts run alongside.
   * - clients
     - 3, 64, 128
     - 300 write-back records, 60 list bursts of one to eight beats and 20 reads at once, ready at 70 %. Every byte must be written once with its value.
   * - priority
     - 3, 32, 64
     - two front-end frames and 200 list bursts of one to eight beats at once, ready at 70 %. Every front-end and list byte must be written once with its value, and the checker asserts the grant order.
   * - drop_late_chirps
     - 2, 16, 48
     - frames start every 2,800 cycles and take their buffer or are dropped at the start, as ctg_seq decides. Both write channels stall from the middle of frame 1 until after frame 4 starts, so frames 3 and 4 are dropped and the last chirps of frame 2 arrive after frame 4 was dropped.
   * - drop_two_per_buffer
     - 2, 16, 48
     - as drop_late_chirps with the stall lasting past frame 6, so frames 3 to 6 are dropped and two dropped frames of each buffer have chirps in flight at once
   * - drop_buffer_retaken
     - 2, 16, 48
     - buffer A held after frame 0 until shortly before frame 4 (as under CUBE_HOLD) and the chirp source paused from the middle of frame 1 until after frame 4 starts, so the chirps of the dropped frame 2 arrive while frame 4 writes the buffer
   * - drain
     - 3, 32, 64
     - records back to back with the port always ready: the write rate (not part of the CI set)

The three drop cases require the order of arrival they are named for and the planned set of dropped frames. On the intake of commit 07e9962, which kept one dropped-frame entry per buffer and cleared it at any other chirp of that buffer, all three fail: drop_late_chirps writes chirp 0 of frame 4 over record 0 of frame 2, drop_two_per_buffer writes frame 3 and reports it done, and drop_buffer_retaken writes a dropped chirp into the planes of frame 5. For every record that enters the write buffer the checker asserts that the frame of its chirp writes the buffer by ``seq_cube_owner`` (``a_record_of_owner``), and that the frame is none of the last four frames of that buffer named by a drop notice (``a_no_record_of_dropped_frame``). It also asserts that no client has more than 64 write bursts granted and not answered (``a_granted_limit``), and that each back-end write client has at most 64 bursts accepted at its port and not answered at B, two per write-back record and one per list address, with nothing accepted at that count (``a_wb_open_limit``, ``a_wb_stop_at_limit``, ``a_list_open_limit``, ``a_list_stop_at_limit``). The write-back count is checked only from the client's first write-idle cycle after both the abort and its registered copy have fallen, because records taken around an abort can be dropped, one taken in the cycle after the abort falls included. For the write-idle levels it asserts that no burst of a client is unanswered at the slave while the client's bit is high (``a_idle_nothing_at_slave``), that no list or write-back burst is then open at the port (``a_list_idle_nothing_open``, ``a_wb_idle_nothing_open``), that bits 1 and 2 are low in the cycle after a transfer of their client is taken (``a_wb_idle_falls``, ``a_list_idle_falls``, not for a record dropped after an abort) and that bit 3 stays high (``a_angle_write_idle``). The checker also asserts the read burst shape, at most 16 reads outstanding, the read count equal to the bursts at the slave (counted from their lengths, not from RLAST) plus those in the address buffer and a last beat still in the read-data port register, no read data without an outstanding read, the list burst shape, handshake rules on every client channel and the grant priority. Frames cut by the abort or the reset are checked for at-most-once writes only. The priority assertion sees the front end meet the list in the priority test and the write-back meet the list in the clients test. The front end and the write-back do not meet in this bench, because the write-back addresses come from the same buffer bases as the front end's.

The same rules are proved on the whole unit by ``dv/formal/ctg_cube_counts.sby`` (``make formal``). The harness drives every input of the write side freely, with a write buffer of two records, and keeps the read path idle, because it shares no state with the write counts. Its slave answers a write ID only while it holds an address of that ID unanswered. The ``small`` task has channel queues of one entry and two front-end tags, and the ``built`` task the built queues of four entries and 64 tags. Both are proved by induction of depth 3 (smtbmc with Yices), with helper assertions that tie the harness counts to the unit's input buffer, intake, issue stage, queues, address buffer, response register and counts. The two cover tasks fill one client at full rate at the built queue depth, with the front end off and every response held back. The list reaches 64 open bursts at step 66. The write-back stops granting at 50 and refuses records at 62 open bursts (step 85), two short of 64, because its data queue cannot hold the beats of every record whose bursts wait ungranted, so ``c_wb_open_at_limit`` was not reached there. Whether another timing reaches it was not shown. On commit 9baf502 the four tasks of this proof passed in 4 s (``small``), 4 s (``built``), 122 s (``cover_list``) and 179 s (``cover_wb``), run one at a time by SymbiYosys on the shared machine. On commit b930770, which holds the same RTL and checker, the 96 full-build cases of the CI set ran at seed 1 with the new assertions (``make -C dv/tests run-case``). 95 passed, among them ``ports_write_responses_held_to_limit``, which reached 64, 50 and 60 bursts open at the port for the front end, the write-back and the list. ``angle_ar1_fetch_s12_nc64_r64_one_vector`` failed on its latency bound (494,693 cycles against 459,296), as listed in its known issue, with no assertion fired.

As a check of the harness we applied faults to copies of the tree, and the ``small`` task failed on each: a write-back grant limit one higher (``a_wb_stop_at_limit``), a list grant limit one higher (``a_list_stop_at_limit``), the write-back idle level without the input buffer (``a_wb_idle_falls``, ``a_wb_idle_nothing_open``) and the list idle level without the data queue (``a_list_idle_falls``). With the exactness rule of commit e43d619, which made the write-back count exact again while the registered abort was still high, a bounded check of the harness fails ``a_wb_idle_nothing_open`` at step 3.

On commit 78cac6d the fifteen cases passed in 156 s, and the three drop cases also at seeds 1 to 8. The proofs of this unit (``ctg_cube_counts`` with its four tasks, ``ctg_cube_read`` and ``ctg_cube_write_arb``) passed, and so did ``ctg_seq_cube`` with the owner assertions. At seed 1 the 29 full-build cases whose names contain drop, stall, review_br, abort or restart passed (``make -C dv/tests run-case``), among them ``full_held_buffer_drop``, ``review_br7_long_pause_drops`` and ``full_peak_beat_rate_write_stall`` (594 s).

Open points
-----------

* A stall pattern that joins more than about five stalls in a row (over 40 us of continuous stall) can still fill the buffer and back-pressure the range FFT. The requirement names one 20 us stall per chirp, and no figure is given for chains.
