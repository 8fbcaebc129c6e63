ctg_out
=======

In the head build ctg_out turns the records of each chirp into the stream packets of :doc:`../interface` (Stream packets) and sends them on the 128-bit AXI4-Stream port. Each packet is built whole in a 32 KB packet buffer and only then streamed, so ``m_axis_tvalid`` stays high from the first beat of a packet to its ``tlast`` beat. The detection-list writer of the full build, ``ctg_out_list``, is described under Detection-list writer.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``ctg_out``
     - unit top and packet buffer (``ctg_ram_1r1w``, 2,048 words of 128 bits, read latency 2)
   * - ``ctg_out_packer``
     - takes chirp statuses and records, writes each packet into the buffer and commits it
   * - ``ctg_out_sender``
     - reads committed packets, drives the stream port and reports every chirp to ctg_seq

Everything runs on ``core_clk``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock and synchronized core reset
   * - ``cfg_bank0``, ``cfg_bank1``
     - in
     - ``ctg_fe_cfg_t``
     - both configuration banks. The chirp's ``desc.generation[0]`` selects one when its status is taken.
   * - ``seq_fe_flush``
     - in
     - 1
     - front-end flush level
   * - ``seq_fe_abort``
     - in
     - 1
     - high while an abort is in progress. Packets are discarded only while both levels are high.
   * - ``bfp_out_chirp_valid``, ``bfp_out_chirp_ready``
     - in, out
     - 1
     - chirp status handshake
   * - ``bfp_out_chirp``
     - in
     - ``ctg_chirp_t``
     - status of the next chirp, before its first record
   * - ``bfp_out_record_valid``, ``bfp_out_record_ready``
     - in, out
     - 1
     - record handshake
   * - ``bfp_out_record``
     - in
     - ``ctg_record_t``
     - R / 2 records per chirp in pair order
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - stream handshake
   * - ``m_axis_tdata``
     - out
     - 128
     - packet bytes, byte *b* of the beat at bits [8 *b* + 7 : 8 *b*]
   * - ``m_axis_tkeep``
     - out
     - 16
     - all ones
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a packet
   * - ``out_seq_chirp_done``
     - out
     - 1, pulse
     - the ``tlast`` beat of the chirp's last packet was accepted in the previous cycle
   * - ``out_seq_chirp_drop``
     - out
     - 1, pulse
     - the chirp was discarded during an abort. Sent once per discarded chirp.
   * - ``out_seq_chirp``
     - out
     - ``ctg_chirp_t``
     - status of the reported chirp, valid with either pulse
   * - ``out_seq_idle``
     - out
     - 1
     - no chirp is held and no report is pending

Every output except ``out_seq_idle``, the two ready signals, ``m_axis_tkeep`` and the stream outputs comes from a flop. ``m_axis_tvalid``, ``m_axis_tdata`` and ``m_axis_tlast`` are selected between the two entries of the stream buffer by a flop.

Packet assembly
---------------

The packer takes a chirp status only when it has finished the previous chirp. While it waits, the status register loads in every cycle, so the status of the take is the one kept. In the next cycle the packer latches the MAC addresses, EtherType, PACKET_PAIRS, FIRST_BIN and BIN_COUNT of the bank selected by the registered generation. ctg_seq does not rewrite a bank while a chirp of its parity is still to be reported, so the bank is the one of the take. The packer then works through the chirp one packet at a time:

#. Plan. The packet holds P = min(PACKET_PAIRS, pairs left) records and takes 3 + ceil(P / 16) + 4 P beats. The exponent register (64 bytes) is cleared.
#. Room. The packer waits until the whole packet fits in the free part of the buffer.
#. Records. Each record is written as four beats, byte 0 first, at its final place after the header and exponent beats. The record is accepted with its fourth beat, so it is read straight from the ctg_bfp output register and never copied. Its exponent byte goes into the exponent register in the cycle of the take, from one of four copies of the port's exponent field loaded a cycle earlier. The record is held from its first beat on, so the copies already hold its exponents.
#. Exponents. ceil(P / 16) beats of the exponent register. The bytes past P are still zero, which gives the padding.
#. Header. Three beats built from the latched fields.
#. Commit. The commit pointer moves past the packet.

The buffer inputs are registered in the packer. Their address and data load in every cycle and only the enable follows the record valid. The address is formed from the packet's commit position, the record index and the beat count, so no address counter steps with the valid. The commit comes one cycle after the last header write, so the sender never reads a beat that is still on its way to the buffer.

A packet of P records takes 4 P + 6 + ceil(P / 16) cycles to assemble, which at PACKET_PAIRS = 16 is 4.4 cycles per record and at PACKET_PAIRS = 1 is 11. Each chirp adds one cycle for the bank. The range FFT delivers at most one record per 16 cycles (R / 2 records in 8 N cycles), so the packer never limits the front end. Back-pressure from a full buffer reaches ctg_bfp as a low ``bfp_out_record_ready``.

Header byte 37 carries the packet index modulo 256. It wraps only when a chirp has more than 256 packets (PACKET_PAIRS = 1 with BIN_COUNT above 512).

Packet buffer
-------------

The buffer holds 2,048 beats (32 KB). The packer and the sender keep 12-bit beat counts (commit and read) that wrap at twice the buffer size, so the occupancy is their difference and a full buffer is told apart from an empty one. A location is free again once the sender has issued its read.

At the default sizes (R = 512, PACKET_PAIRS = 16) a chirp is 16 packets of 68 beats, 1,088 beats in all. The range FFT produces one chirp's records in 4,096 cycles of each 9,408-cycle chirp period, so a 20 us (7,680-cycle) ``m_axis_tready`` stall can meet at most one chirp's worth of new records. That fits in the buffer with room to spare, and after the stall the port drains a chirp in about 1,100 cycles.

The buffer is 16 banks of two ``fakeregfile_128x64`` macros, so each write-data bit drives 16 macro pins. The placement of the third ``make pnr PNR_UNIT=ctg_out`` attempt (commit 8f6c0b4), timed after clock tree synthesis with the port delays of commit 210f029, missed hold by up to 179 ps at BC at 630 endpoints, every one a write-data pin of the buffer fed from the packer's registers, because the macro clock pins sat about 240 ps later on the tree than the registers' (:doc:`../synthesis`, Port delays). The macros require 50 ps of hold. ctg_out therefore registers the write enable, address and data a second time on the falling edge of ``clk`` and feeds the buffer from there. The write still lands at the same rising edge, so no cycle moves, while the write pins get half a period of hold margin and the paths from the packer's registers and to the macros each get half a period for setup. The stage costs 140 flops (one enable, 11 address and 128 data), and the enable flop is reset. ASAP7 has no falling-edge flop with an asynchronous reset, so Yosys maps the enable flop to a rising-edge one behind a clock inverter (dfflibmap on the SEQ view), which the flow clones next to the flop before clock tree synthesis. No layout of ctg_out has been run with the stage yet.

Streaming
---------

The sender issues buffer reads while committed beats remain and its prefetch FIFO (``ctg_fifo_sync``, eight entries) has a free entry, counting the reads still in the buffer's two-cycle pipeline. The FIFO therefore never refuses a beat. Its output feeds the stream buffer directly, a two-entry ``ctg_skid_buffer`` whose entries drive the port. An entry is written only when it is free at the start of the cycle, so ``m_axis_tready`` moves only the buffer's read side and flags, and beats still leave back to back. A beat reaches the port in the cycle after it leaves the FIFO, as it did through a single register.

The prefetch FIFO needs one extra cycle to restart from its RAM after running nearly empty. A packet therefore starts only when at least four beats are queued. Inside a packet every beat is already committed and reads never pause, so the FIFO keeps up at one beat per cycle and ``m_axis_tvalid`` stays high until ``tlast``.

The sender parses each beat as it leaves the FIFO, and no side queue is kept:

* beat 0 gives the flags (byte 15);
* beat 1 gives frame, loop, slot, profile and timestamp (bytes 16 to 31);
* beat 2 gives 2 P (byte 35), from which the position of the ``tlast`` beat is computed, the generation (byte 36) and the NO_BUFFER flag (byte 40).

The chirp status for the reports is rebuilt from these bytes, because every field of ``ctg_chirp_t`` but the descriptor's close flag is in the header. The close flag is not needed past ctg_ifm, and SAMPLES_LOST (byte 15 bit 7) marks such a chirp.

A packet's first beat appears on the port 12 + ceil(P / 16) cycles after its last record is accepted, when the port is free.

Reports
-------

Every chirp whose status ctg_out has taken is reported exactly once:

* ``out_seq_chirp_done`` in the cycle after the ``tlast`` beat of the chirp's last packet is accepted;
* ``out_seq_chirp_drop`` in the cycle after the last beat of the chirp's last packet is discarded.

The chirp status of a report is taken when the chirp's last beat leaves the FIFO, and the beat carries a mark through the stream buffer. A packet is longer than the buffer, so at most one marked beat waits there. A sunk last beat waits while a marked beat is still in the buffer, so reports keep chirp order and the status register is not reloaded before the done pulse. The two pulses never coincide. ``out_seq_idle`` is high when the packer waits for a chirp status, every committed beat has left the FIFO, the stream buffer is empty and no report pulse is pending.

Flush and abort
---------------

ctg_out discards packets only while ``seq_fe_flush`` and ``seq_fe_abort`` are both high. The sender acts on a registered copy of the two levels together, a cycle after they rise and fall. An ADC-domain reset also raises the flush, but chirps already complete in the core must still be delivered then, so the flush alone changes nothing here.

While discarding, the packer keeps taking records and building packets, including those that ctg_bfp still delivers, and the sender decides at the first beat of each packet whether to send or sink it:

* A packet already begun on the port is completed.
* Any later packet is sunk at one beat per cycle, with ``m_axis_tvalid`` low.
* Once a packet of a chirp has been sunk, the rest of that chirp is sunk too, even if the abort ends first, so no chirp reaches the port in part after a gap.

A chirp whose last packet is sunk is reported with ``out_seq_chirp_drop``. That includes a chirp whose earlier packets were sent. The uniform path keeps reports in chirp order.

A core reset clears the unit and drops the buffer contents. ``m_axis_tvalid`` is low during the reset and in the first cycle after it.

Inputs and loads
----------------

Every input of ctg_out that reached more than 32 flops in the same cycle is now registered or kept off the wide enables. The counts are from the load counter of :doc:`../synthesis` run on the head build's sources, largest bit of each port, first through ``scripts/unit_loads.sh`` with ``rtl/head.f`` and now through ``make loads LOADS_UNIT=ctg_out``, which takes the head build's list for this unit. The counts before are from commit 89e4be2 and those after from commit e6c1ba5.

.. list-table:: Inputs of ctg_out, before and after
   :header-rows: 1

   * - Input
     - Loads before (direct, reach)
     - Loads after (direct, reach)
     - Change
   * - ``m_axis_tready``
     - 2, 1,729
     - 3, 12
     - two-entry stream buffer, reports taken from the popped beat
   * - ``bfp_out_record_valid``
     - 2, 693
     - 2, 20
     - buffer address and data load in every cycle, exponent byte written from the held record
   * - ``bfp_out_chirp_valid``
     - 1, 322
     - 1, 7
     - status register loads while the packer waits, bank read a cycle later
   * - ``seq_fe_flush``, ``seq_fe_abort``
     - 1, 258
     - 1, 1
     - registered discard level
   * - ``bfp_out_chirp`` (generation bit)
     - 141, 151
     - 1, 1
     - bank selected by the registered generation
   * - ``bfp_out_record`` (exponent field)
     - 64, 64
     - 4, 4
     - four copies of the exponent field, one per exponent beat

On commit 04e819e ``make loads LOADS_UNIT=ctg_out`` gave the same counts, and no input of the unit reaches more than 20 flops or macro pins in the same cycle:

.. list-table:: Inputs of ctg_out on commit 04e819e (``make loads LOADS_UNIT=ctg_out``, largest bit of each port)
   :header-rows: 1

   * - Input
     - Largest bit
     - Direct loads
     - Same-cycle reach
   * - ``bfp_out_record_valid``
     - 0
     - 2
     - 20
   * - ``m_axis_tready``
     - 0
     - 3
     - 12
   * - ``bfp_out_chirp_valid``
     - 0
     - 1
     - 7
   * - ``bfp_out_record``
     - 512 (exponents, bit 0)
     - 4
     - 4
   * - ``cfg_bank0``, ``cfg_bank1``
     - 303 (BIN_COUNT, bit 1)
     - 1
     - 2
   * - ``seq_fe_flush``, ``seq_fe_abort``
     - 0
     - 1
     - 1
   * - ``bfp_out_chirp``
     - 0
     - 1
     - 1

Assertions
----------

``ctg_out_checker`` is bound to ctg_out in ``rtl/sva/ctg_out_checker.sv``. It checks:

* the valid/ready rules on the stream port, ``tvalid`` low in reset and in the first cycle after it, and ``tkeep`` all ones;
* ``tvalid`` stays high inside a packet, every header has version 1 and 2 P with P from 1 to 64, and ``tlast`` falls on beat 3 + ceil(P / 16) + 4 P - 1;
* records arrive inside a chirp, with pair indices from 0 and the last flag on pair BIN_COUNT / 2 - 1, and the bank settings are valid;
* the record ready is raised only while a record is held, and the bank of a taken chirp holds in the next cycle;
* the buffer never holds more than 2,048 beats and the prefetch FIFO never refuses a beat;
* done and drop never coincide, and at idle every chirp taken has been reported;
* every report carries the status of the next chirp taken, in the order taken, with every field but the descriptor's close flag.

Detection-list writer
---------------------

In the full build ``ctg_out_list`` writes the LIST phase of a frame: the kept detections of ctg_cfar as 32-byte records, then the list header, both in the formats of :doc:`../interface` (Back end, Detection record and List header). Writes go to ctg_cube as client 2. The module has its own file in ``rtl/out/`` and shares no logic with the stream packetizer.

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
   * - ``seq_be_cfg``, ``seq_be_frame``
     - in
     - ``ctg_be_cfg_t``, ``ctg_be_frame_t``
     - list base, FIRST_BIN, BIN_COUNT, NUM_SLOTS, LOG2_CHIRPS, and the frame facts of the header. BAD is read from ``seq_be_frame`` when the header is formed.
   * - ``seq_out_start``
     - in
     - 1, pulse
     - start of LIST, only while ``out_seq_idle`` is high. The writer starts from a registered copy a cycle later.
   * - ``seq_be_abort``
     - in
     - 1
     - abort level, registered before the writer acts on it
   * - ``out_seq_done``
     - out
     - 1, pulse
     - the header's write response has returned (DETECTIONS)
   * - ``out_seq_idle``
     - out
     - 1
     - no list in progress or starting, no burst waiting for its beats and the write buffer empty
   * - ``cfar_out_count``, ``cfar_out_overwrites``
     - in
     - 11, 19
     - COUNT and the overwrite count, taken at the start
   * - ``out_cfar_rd_valid``, ``out_cfar_rd_index``, ``cfar_out_rd_valid``, ``cfar_out_rd_entry``
     - out, out, in, in
     - 1, 10, 1, ``ctg_detection_t``
     - list read port of ctg_cfar, answered two cycles after the read. The answer is registered before the record queue.
   * - ``out_aoa_rd_valid``, ``out_aoa_rd_index``, ``aoa_out_rd_valid``, ``aoa_out_rd_angle``
     - out, out, in, in
     - 1, 10, 1, ``ctg_angle_t``
     - angle fields of ctg_aoa, asked with the same position in the same cycle as the list entry and answered with it
   * - ``out_cube_list_aw_valid``, ``out_cube_list_aw_ready``, ``out_cube_list_aw``
     - out, in, out
     - 1, 1, ``ctg_cube_list_aw_t``
     - burst address and length
   * - ``out_cube_list_w_valid``, ``out_cube_list_w_ready``, ``out_cube_list_w``
     - out, in, out
     - 1, 1, ``ctg_cube_list_w_t``
     - burst beats
   * - ``cube_seq_write_idle``
     - in
     - 4
     - per-client idle levels of ctg_cube. Bit 2 (the list client) is used.

Records
~~~~~~~

A cycle after ``seq_out_start`` the writer latches COUNT, the overwrite count, the list base and FIRST_BIN, from the registered start and a registered copy of the base. Record n goes to BASE + 32 + 32 n. Bursts take up to eight records and end at a 4 KB page boundary, so a burst has min(8, records left, beats left in the page) beats. An address runs at most two bursts ahead of the beats, and the beats of a burst are sent only after its address has been taken. The address register loads only while it is empty, and the burst length is written into the length queue a cycle after its address is taken, so ``out_cube_list_aw_ready`` loads only the valid flop, the flag that writes the queue and the low-level flag of the header wait. A burst of eight beats hides the cycle between addresses. The queue write costs one core cycle only when the queue is empty, as for the first burst of a list, whose first beat is offered three cycles after its address is taken.

Records are read from ctg_cfar in order into an eight-entry ``ctg_fifo_sync``. The list entry and the angle fields of the same position arrive together two cycles after the read, and both are registered with the entry's valid before they enter the FIFO, so ``cfar_out_rd_valid`` loads one flop instead of the FIFO's write enables. A record therefore enters the FIFO three cycles after its read. A read is issued only while the FIFO and the three stages of reads in flight leave room for its answer, because an answer cannot be held. Each beat is formed from the FIFO head: the range bin FIRST_BIN + i, the Doppler bin, the power, the two edge flags, the estimate and the angle fields, whose packed layout is that of bytes 12 to 31. With AOA_CTRL.ENABLE clear the writer puts zeros there whatever ctg_aoa returns.

Beats leave through a two-entry ``ctg_skid_buffer`` whose entries drive the port. A beat enters only while an entry is free, which the buffer's state shows a cycle ahead, so ``out_cube_list_w_ready`` moves only the buffer's pointers and full flags, not the record FIFO or the beat counters. The buffer keeps its state once per 48 data bits, and the ready reaches three flop pins in each of the six groups of the 257-bit beat. With one entry offered and the other free, a beat can enter and another leave in the same cycle, so beats still go out back to back. A beat is offered in the cycle after it enters the buffer. The header beat takes the same path.

Header
~~~~~~

ctg_cube counts a burst outstanding from the moment it takes the address until its response. After the last record address has been taken, the writer waits until it has seen ``cube_seq_write_idle[2]`` low at least once and then high, so an idle level that has not yet counted the last bursts cannot end the wait. With COUNT = 0 it waits only for the level to be high. ctg_seq marks the frame BAD a few cycles after an error response, so the header is formed only after the level has been high for four cycles, and BAD then covers every record response. The header is written at BASE as one beat after its address has been taken. ``out_seq_done`` follows when the level has gone low and high again after the header address, which is the header's own response.

Abort
~~~~~

The writer registers ``seq_be_abort`` and acts on it a cycle later, as ctg_cube does, so a burst addressed in the first cycle of the abort is completed like any other. ``out_seq_done`` is also held back by the port's abort. While the registered abort is high no new burst address is issued. A burst address already presented is held until it is taken, because the channel may not withdraw it, and every burst whose address was taken gets all its beats, so ctg_cube is never left waiting for data. ``out_seq_done`` is not raised after an abort. The exit depends on the state the abort finds:

* During the records, the writer drains. It keeps reading records up to the last one addressed and sends their beats, and it returns to idle once no address is presented, the burst-length queue and the write buffer are empty and no list read is in flight.
* While it waits for the record responses, or in the header state before the header address is presented, every addressed burst has been sent, so the drain ends at once.
* With the header address presented or taken, the header beat is sent, and the writer then returns to idle through the answer state without waiting for the header's response. The header beat may still wait in the write buffer then, and ``out_seq_idle`` stays low until it has left.

The drain tests the level of the burst-length queue and its pending write, not its output valid. A length passes through the write flag and the queue's read stage before it reaches the output register, so the output can be empty for two cycles while a burst still waits for its beats. Both queues are cleared in idle, so the next list starts with no stale length or record.

The writer does not wait for the write responses of an aborted list. ctg_seq ends the abort only once ``cube_seq_write_idle[2]`` shows every list response back, and it starts the next list only after that.

Inputs and loads
~~~~~~~~~~~~~~~~

Every input of the writer that reached more than 32 flops in the same cycle is now registered or kept off the wide enables. The counts are from the load counter of :doc:`../synthesis` on the writer alone, largest bit of each port. The counts after for ``out_cube_list_aw_ready`` and ``out_cube_list_w_ready`` are from ``make loads LOADS_UNIT=ctg_out_list`` at commits ae0d92a and 2af7ed8. Every input of the writer reaches 18 flop pins or fewer at 2af7ed8, and again on commit 04e819e (second table).

.. list-table:: Inputs of ctg_out_list, before and after
   :header-rows: 1

   * - Input
     - Loads before (direct, reach)
     - Loads after (direct, reach)
     - Change
   * - ``out_cube_list_w_ready``
     - 2, 2,476
     - 6, 18
     - two-entry ``ctg_skid_buffer``
   * - ``cfar_out_rd_valid``
     - 1, 2,138
     - 1, 1
     - list entry and angle fields registered before the record FIFO
   * - ``seq_out_start``
     - 2, 234
     - 1, 1
     - registered start
   * - ``out_cube_list_aw_ready``
     - 1, 221
     - 1, 5
     - the address register loads only while empty, and the length queue is written a cycle after the address is taken
   * - ``seq_be_abort``
     - 10, 194
     - 2, 2
     - registered abort, the port's abort only on DETECTIONS
   * - ``seq_be_cfg`` (list base)
     - 5, 36
     - 1, 1
     - registered copy of the base

.. list-table:: Inputs of ctg_out_list on commit 04e819e (``make loads LOADS_UNIT=ctg_out_list``, largest bit of each port)
   :header-rows: 1

   * - Input
     - Largest bit
     - Direct loads
     - Same-cycle reach
   * - ``out_cube_list_w_ready``
     - 0
     - 6
     - 18
   * - ``cube_seq_write_idle``
     - 2 (list client)
     - 5
     - 15
   * - ``seq_be_cfg``
     - 25 (AOA_CTRL.ENABLE)
     - 5
     - 5
   * - ``out_cube_list_aw_ready``
     - 0
     - 1
     - 5
   * - ``seq_be_abort``, ``cfar_out_count``
     - 0
     - 2
     - 2
   * - ``seq_be_frame``, ``seq_out_start``, ``cfar_out_overwrites``, ``cfar_out_rd_valid``, ``cfar_out_rd_entry``, ``aoa_out_rd_angle``
     - 0
     - 1
     - 1
   * - ``aoa_out_rd_valid``
     - 0
     - 0
     - 0

``aoa_out_rd_valid`` has no load, because the angle fields arrive with the list entry and its valid.

Assertions of the writer
~~~~~~~~~~~~~~~~~~~~~~~~

``ctg_out_list_checker`` is bound to ctg_out_list in ``rtl/sva/ctg_out_list_checker.sv``. It checks the valid/ready rules on both write channels, bursts on 32-byte beats that never cross 4 KB, no beat before its burst address is taken, no open burst while idle, list reads only while a list is in progress, and done and start only in their states.

``ctg_list_order_checker`` is bound to the full top and follows the list client against the write responses on ``m_axi``. It checks that the header is addressed only after every record beat is written and every record burst answered, that no record burst follows the header, that no beat is offered without a burst address taken for it, that ``out_seq_done`` comes once, only after the header's response and never after an abort, that DETECTIONS follows the done, and that the writer is idle only with every addressed burst sent. The same rules, except the DETECTIONS one, are proved on the writer by ``dv/formal/ctg_out_list.sby`` (k-induction) against a model of the list client of ctg_cube, with the FIFO model in place of ``ctg_fifo_sync``.

The top-level case ``review_list_abort_second_burst_addressed`` runs a list of eleven records placed so that they leave as bursts of eight, one and two beats, the one-beat burst on the last beat of a page, while the memory takes one W beat every three cycles. It writes ABORT at every cycle of a window across the list, so that in some sub-runs the abort reaches the writer in the cycle of the one-beat burst's beat with the two-beat burst just addressed and every record already read. Each abort must end within 1,000 cycles with nothing outstanding, and the next frame's list and header must match the model.

The unit testbench of ctg_cfar (``dv/unit/cfar``) runs the writer against a write sink with random address and data readiness and random response latency. It compares every record and the header with ``Backend::list_writes`` of the back-end model, checks that the header address comes only after every record response, and in one case answers a record burst with SLVERR, sets BAD two cycles later as ctg_seq would and expects BAD in the header. A stand-in for ctg_aoa answers every angle read two cycles on with bytes drawn from the position, which must appear at bytes 12 to 31, or zeros with AOA_CTRL.ENABLE clear.
