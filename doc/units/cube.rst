ctg_cube
========

ctg_cube is the memory port of the full build. It takes the compressed records of the front end, holds them in a 32 KB write buffer and writes them to the range cube through a 256-bit AXI4 master with 40-bit addresses. This release carries the front-end write path. The read channels are present on the port and held idle, and the Doppler write-back and detection-list clients will join the same write channels later. Everything runs on ``core_clk``.

Ports
-----

Pulses and levels toward ctg_seq come from flops, and the AXI payload comes from the output register of a two-entry channel queue. The handshake outputs are small functions of flops, except that ``bfp_cube_record_ready`` also follows ``seq_fe_flush`` and ``seq_fe_abort`` in the same cycle. Pulses are one cycle wide.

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
   * - ``seq_cube_drop``, ``seq_cube_drop_frame``
     - in
     - 1 pulse, 32
     - the frame of that number is dropped. The pulse must come before the frame's first chirp status.
   * - ``cube_seq_chirp_done``
     - out
     - 1 pulse
     - the last record of a chirp was accepted into the write buffer, or discarded because its frame was dropped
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
     - bit *c*: client *c* has no write burst issued without its response, and for the front end (bit 0) nothing queued inside ctg_cube either
   * - ``cube_seq_axi_error``
     - out
     - 1 pulse
     - a write response was SLVERR or DECERR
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

.. list-table:: AXI4 master
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_axi_aw*``
     - 
     - as in the interface specification
     - ``awid`` is the client, 0 for the front end. ``awburst`` INCR, ``awcache`` 0011, ``awlock``, ``awprot`` and ``awqos`` 0.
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
     - ``arvalid`` held low, the other read address fields constant
   * - ``m_axi_r*``
     - 
     - 4, 256, 2
     - ``rready`` high from the first cycle after reset, data ignored

Operation
---------

A chirp status is taken only when no chirp is open. It fixes the buffer *b* (bit 0 of the frame number), the start index t Nc + k and the step S Nc of that chirp, both formed with shifts because Nc is a power of two. Each record takes the current index and adds the step, so record *p* gets (p S + t) Nc + k without a multiplier. The record, its exponent byte, the 21-bit index, the buffer bit and a frame-last mark (last record of the last chirp of a frame) go into the write buffer as one 543-bit entry. The chirp is reported done in the cycle after its last record enters the buffer.

The write buffer is a first-word-fall-through FIFO of 512 entries on a one-read one-write RAM, so it holds two default chirps of records (32 KB of mantissas) with their exponents. The issue stage pops one entry at a time, adds the index to the plane bases (index times 64 for the mantissa plane) and produces, in this order:

* the record burst: address MANT + 64 index, ``awlen`` 1, ``awsize`` 5, two beats with every strobe set, record bytes 0 to 31 first;
* the exponent write: address EXP + index, ``awlen`` 0, ``awsize`` 0, one beat with the exponent byte on every lane and only strobe EXP[4:0] set.

Address and data leave through separate two-entry queues, so a record costs three data cycles and the address channel runs ahead. With no backpressure the buffer drains one record every three cycles.

Responses
~~~~~~~~~

The front end writes with one ID, so its responses return in issue order. A tag queue of 32 entries keeps the buffer bit and the frame-last mark of each front-end burst, and a burst is offered on the address channel only while the tag queue has room. At most 32 front-end bursts are therefore outstanding. The frame-last mark sits on the exponent write of the frame's last record, which is the last front-end burst of the frame, so ``cube_seq_frame_done`` follows its response. An error response is reported with its client and response, and for the front end with the buffer from the tag. The write still counts as returned.

Each client has an 8-bit count of bursts accepted on the address channel and not yet answered, indexed by ID. ``cube_seq_write_idle`` is formed from these counts. Only the front end issues writes in this release, so bits 1 to 3 stay high.

Dropped frames
~~~~~~~~~~~~~~

We keep one dropped-frame entry per buffer parity, because the next frame can be dropped while records of the previous one are still arriving. A chirp whose frame matches the entry of its parity is taken and its records are accepted and thrown away, and the chirp is still reported with ``cube_seq_chirp_done``. The entry is forgotten when a chirp of a later frame of that parity arrives. Nothing of a dropped frame is written and it gets no ``cube_seq_frame_done``.

Abort and resets
~~~~~~~~~~~~~~~~

While ``seq_fe_flush`` and ``seq_fe_abort`` are both high, records are accepted and discarded, the open chirp is reported with ``cube_seq_chirp_drop`` at its last record, and the write buffer is cleared. The record in the issue stage is completed, both its bursts and all three data beats, so no address is left without its data. Up to four bursts can therefore still appear after the abort begins. The unit then waits for every outstanding response and raises ``cube_seq_idle``. A flush without the abort (an ADC-domain reset) changes nothing here, because complete chirps must still be written.

A core reset clears every flop. AWVALID, WVALID and ARVALID are low while ``rst_n`` is low and in the first cycle after release, and the chirp and record readies and ``bready`` stay low for that cycle too. Writes in flight are lost with the interconnect, which shares the reset.

Timing
~~~~~~

No stage holds more than one add. The chirp start index is a shift and a 21-bit add, the per-record index one 21-bit add, and each plane address one 40-bit add from registered operands. The write buffer output is registered in the FIFO before the issue stage uses it.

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

All six passed in the last run. Frames cut by the abort or the reset are checked for at-most-once writes only.

Open points
-----------

* A dropped-frame entry is matched by frame number. Frame numbers restart from 0 after an ADC-domain reset, so a dropped frame whose chirps are all gone before the reset could, in principle, match a new frame of the same number if no chirp of another frame of that parity came in between. A per-frame start notice from ctg_seq (frame number and drop flag for every frame) would remove this.
* With the stall placed at a random point of each chirp period instead of a fixed one, two stalls can nearly abut into 40 us. In that case the write buffer fills and the record source waited up to 7,859 cycles in one trial. The tests use a fixed offset per run.
