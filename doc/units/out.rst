ctg_out
=======

In the head build ctg_out turns the records of each chirp into the stream packets of :doc:`../interface` (Stream packets) and sends them on the 128-bit AXI4-Stream port. Each packet is built whole in a 32 KB packet buffer and only then streamed, so ``m_axis_tvalid`` stays high from the first beat of a packet to its ``tlast`` beat. The detection-list writer of the full build is not part of this release.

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

Every output except ``out_seq_idle``, the two ready signals and ``m_axis_tkeep`` comes from a flop.

Packet assembly
---------------

The packer takes a chirp status only when it has finished the previous chirp. It then latches the status, the selected bank's MAC addresses, EtherType, PACKET_PAIRS, FIRST_BIN and BIN_COUNT, and works through the chirp one packet at a time:

#. Plan. The packet holds P = min(PACKET_PAIRS, pairs left) records and takes 3 + ceil(P / 16) + 4 P beats. The exponent register (64 bytes) is cleared.
#. Room. The packer waits until the whole packet fits in the free part of the buffer.
#. Records. Each record is written as four beats, byte 0 first, at its final place after the header and exponent beats. The record is accepted with its fourth beat, so it is read straight from the ctg_bfp output register and never copied. Its exponent byte goes into the exponent register.
#. Exponents. ceil(P / 16) beats of the exponent register. The bytes past P are still zero, which gives the padding.
#. Header. Three beats built from the latched fields.
#. Commit. The commit pointer moves past the packet.

The buffer inputs are registered for the macro setup time. The commit comes one cycle after the last header write, so the sender never reads a beat that is still in that register.

A packet of P records takes 4 P + 6 + ceil(P / 16) cycles to assemble, which at PACKET_PAIRS = 16 is 4.4 cycles per record and at PACKET_PAIRS = 1 is 11. The range FFT delivers at most one record per 16 cycles (R / 2 records in 8 N cycles), so the packer never limits the front end. Back-pressure from a full buffer reaches ctg_bfp as a low ``bfp_out_record_ready``.

Header byte 37 carries the packet index modulo 256. It wraps only when a chirp has more than 256 packets (PACKET_PAIRS = 1 with BIN_COUNT above 512).

Packet buffer
-------------

The buffer holds 2,048 beats (32 KB). The packer and the sender keep 12-bit beat counts (commit and read) that wrap at twice the buffer size, so the occupancy is their difference and a full buffer is told apart from an empty one. A location is free again once the sender has issued its read.

At the default sizes (R = 512, PACKET_PAIRS = 16) a chirp is 16 packets of 68 beats, 1,088 beats in all. The range FFT produces one chirp's records in 4,096 cycles of each 9,408-cycle chirp period, so a 20 us (7,680-cycle) ``m_axis_tready`` stall can meet at most one chirp's worth of new records. That fits in the buffer with room to spare, and after the stall the port drains a chirp in about 1,100 cycles.

Streaming
---------

The sender issues buffer reads while committed beats remain and its prefetch FIFO (``ctg_fifo_sync``, eight entries) has a free entry, counting the reads still in the buffer's two-cycle pipeline. The FIFO therefore never refuses a beat. Its output feeds the stream register directly.

The prefetch FIFO needs one extra cycle to restart from its RAM after running nearly empty. A packet therefore starts only when at least four beats are queued. Inside a packet every beat is already committed and reads never pause, so the FIFO keeps up at one beat per cycle and ``m_axis_tvalid`` stays high until ``tlast``.

The sender parses each beat as it leaves the FIFO, and no side queue is kept:

* beat 0 gives the flags (byte 15);
* beat 1 gives frame, loop, slot, profile and timestamp (bytes 16 to 31);
* beat 2 gives 2 P (byte 35) and the generation (byte 36), from which the position of the ``tlast`` beat is computed.

The chirp status for the reports is rebuilt from these bytes, because every field of ``ctg_chirp_t`` is in the header.

A packet's first beat appears on the port 12 + ceil(P / 16) cycles after its last record is accepted, when the port is free.

Reports
-------

Every chirp whose status ctg_out has taken is reported exactly once:

* ``out_seq_chirp_done`` in the cycle after the ``tlast`` beat of the chirp's last packet is accepted;
* ``out_seq_chirp_drop`` in the cycle after the last beat of the chirp's last packet is discarded.

The two pulses never coincide. ``out_seq_idle`` is high when the packer waits for a chirp status, every committed beat has left the FIFO, the stream register is empty and no report pulse is pending.

Flush and abort
---------------

ctg_out discards packets only while ``seq_fe_flush`` and ``seq_fe_abort`` are both high. An ADC-domain reset also raises the flush, but chirps already complete in the core must still be delivered then, so the flush alone changes nothing here.

While discarding, the packer keeps taking records and building packets, including those that ctg_bfp still delivers, and the sender decides at the first beat of each packet whether to send or sink it:

* A packet already begun on the port is completed.
* Any later packet is sunk at one beat per cycle, with ``m_axis_tvalid`` low.
* Once a packet of a chirp has been sunk, the rest of that chirp is sunk too, even if the abort ends first, so no chirp reaches the port in part after a gap.

A chirp whose last packet is sunk is reported with ``out_seq_chirp_drop``. That includes a chirp whose earlier packets were sent. The uniform path keeps reports in chirp order.

A core reset clears the unit and drops the buffer contents. ``m_axis_tvalid`` is low during the reset and in the first cycle after it.

Assertions
----------

``ctg_out_checker`` is bound to ctg_out in ``rtl/sva/ctg_out_checker.sv``. It checks:

* the valid/ready rules on the stream port, ``tvalid`` low in reset and in the first cycle after it, and ``tkeep`` all ones;
* ``tvalid`` stays high inside a packet, every header has version 1 and 2 P with P from 1 to 64, and ``tlast`` falls on beat 3 + ceil(P / 16) + 4 P - 1;
* records arrive inside a chirp, with pair indices from 0 and the last flag on pair BIN_COUNT / 2 - 1, and the bank settings are valid;
* the buffer never holds more than 2,048 beats and the prefetch FIFO never refuses a beat;
* done and drop never coincide, and at idle every chirp taken has been reported.
