ctg_aoa
=======

ctg_aoa runs the AOA phase of the full build. It walks the detection list of ctg_cfar, fetches the Doppler-cube samples of each detection through ctg_cube, corrects them for the channel calibration and the TDM Doppler phase, and forms every steering vector of the grid against them on 32 complex MACs. The peak beam, its power and the powers of its four grid neighbours go into a result RAM by list position, which ctg_out reads during LIST. The arithmetic is defined in :doc:`../backend` (Angle estimation).

The unit is a chain of four parts with queues between them, so the fetch of later detections runs while the MACs work on an earlier one:

* The fetch reads list entries from ctg_cfar and asks ctg_cube for one mantissa beat per slot of each detection and for the exponent beats that hold its exponent bytes, one per slot at Nc of 64 and more, or as one burst at Nc = 32 (S beats) and at Nc = 16 (ceil(S / 2) beats). Up to D mantissa beats and 32 exponent beats are in flight across detections, of which ctg_cube keeps 16 bursts outstanding at the memory.
* The correction decodes one slot (16 receivers) per cycle, applies the calibration and the phase rotation, and writes the 16 S corrected samples z of a detection into one of four z banks.
* The beamformer reads one z row of 32 channels and the matching steering row per cycle, ceil(16 S / 32) cycles per vector, and gives the beam power B of every vector.
* The peak part keeps the running peak, writes every B into a power RAM and reads back the four neighbours of the peak.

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
     - NUM_SLOTS, LOG2_CHIRPS and the angle settings (``seq_be_cfg.aoa``), and the cube buffer of the frame
   * - ``seq_aoa_start``
     - in
     - 1, pulse
     - start of AOA, after DOPPLER ended
   * - ``seq_be_abort``
     - in
     - 1
     - abort level (see Abort)
   * - ``aoa_seq_done``
     - out
     - 1, pulse
     - every detection has its angle fields. With ENABLE clear or COUNT = 0 it follows the start in the next cycle.
   * - ``aoa_seq_busy``
     - out
     - 1
     - high from the cycle after a start with work up to the cycle before done, or until an abort
   * - ``aoa_seq_idle``
     - out
     - 1
     - no phase runs and nothing of the unit is in flight, registered

.. list-table:: List, cube and result ports
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``cfar_out_count``
     - in
     - 11
     - COUNT of the list, taken at a start with work
   * - ``aoa_cfar_rd_valid``, ``aoa_cfar_rd_index``
     - out
     - 1, 10
     - list read of position n, answered two cycles later
   * - ``cfar_out_rd_valid``, ``cfar_out_rd_entry``
     - in
     - 1, ``ctg_detection_t``
     - list entry, of which the row and the Doppler bin are used
   * - ``aoa_cube_rd_req_valid``, ``aoa_cube_rd_req_ready``
     - out, in
     - 1
     - read request handshake, request from a two-entry buffer
   * - ``aoa_cube_rd_req``
     - out
     - ``ctg_cube_rd_req_t``
     - one beat: the half of record (p, t, d) that holds bin 2p + b, or the exponent-plane beat that holds its exponent byte
   * - ``cube_aoa_rd_beat_valid``, ``cube_aoa_rd_beat``
     - in
     - 1, ``ctg_cube_rd_beat_t``
     - beats in request order. An error beat carries zero data and is used as such.
   * - ``out_aoa_rd_valid``, ``out_aoa_rd_index``
     - in
     - 1, 10
     - angle fields of list position n, during LIST, registered at the port
   * - ``aoa_out_rd_valid``, ``aoa_out_rd_angle``
     - out
     - 1, ``ctg_angle_t``
     - the fields two cycles after the read, straight from the result RAM, zero for a frame with ENABLE clear

.. list-table:: Tables 4 to 7
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``seq_aoa_table_req``, ``seq_aoa_table_write``
     - in
     - 1
     - access pulse and its direction
   * - ``seq_aoa_table_select``
     - in
     - 2
     - TABLE - 4: calibration, steering vectors 0 to 255, steering vectors 256 to 511, phase step
   * - ``seq_aoa_table_index``, ``seq_aoa_table_wdata``
     - in
     - 16, 32
     - entry and write data, bits [15:0] only for the phase step
   * - ``aoa_seq_table_rvalid``, ``aoa_seq_table_rdata``
     - out
     - 1 pulse, 32
     - read data, 5 cycles after the request (3 cycles for the phase step)

ctg_seq refuses every table access while ``aoa_seq_busy`` is high or the back end is in AOA.

Every access reaches its table two cycles after the port, through ctg_aoa_table. The first stage keeps one copy of the request per group of eight steering lanes, per group of eight calibration RAMs and for the phase steps, and the second stage keeps one copy per steering RAM and per calibration RAM, so no flop drives more than eight copies or the pins of one RAM. Reads take the same two stages as writes, so accesses reach a table in port order and a read after a write returns the new word. The request registers of ctg_seq_table therefore drive only the first stage.

An access lands two cycles after ctg_seq_table let it through with the unit idle. A phase started in between takes its first slot only after a list read and a cube read have returned, several cycles later, so the RAM ports and the phase steps are still free. The checker asserts this and compares every copy with the port two cycles earlier.

Fetch
-----

List entries are read ahead into a queue of four. For each detection the fetch issues, slot by slot, the mantissa beat and then the exponent beat. At Nc = 32 the exponent bytes of the S slots sit at the same byte of S consecutive exponent-plane beats, so the fetch issues the mantissa beat of slot 0, one exponent request of S beats from slot 0, and then the mantissa beats of slots 1 to S - 1. At Nc = 16 a beat holds the bytes of two consecutive segments, so the same order is used with an exponent request of ceil(S / 2) beats. A detection then takes S + 1 requests, which ctg_cube issues as S + ceil(S / 8) bursts at Nc = 32 and S + 1 at Nc = 16, or one more at a 4 KB boundary, instead of 2 S. Requests leave through a two-entry buffer. An entry is written only when it is empty at the start of the cycle, so ``aoa_cube_rd_req_ready`` moves only the buffer's read side and full flags, not the list queue, the credits or the issue state, and requests still leave back to back. A stop drops the entry not yet offered and holds the offered one until ctg_cube takes it. The beats return in request order. Each beat and its valid are registered at the port, and a receive state that walks the same sequence, counting the beats of a burst, sorts them a cycle later. The checker asserts the request order and follows every request with its plane and length, so that each beat must leave the beat register for its own request's plane in turn.

A queue of D mantissa beats (BEAT_QUEUE_DEPTH, 16) and a queue of 32 exponent entries (EXPONENT_QUEUE_DEPTH), one per exponent beat, hold the returned beats, and a credit per queue keeps room for every beat before it is asked for. An exponent burst takes one credit per beat at once, S at Nc = 32 and ceil(S / 2) at Nc = 16, and the exponent queue holds two bursts of 12 slots, so the burst of the next detection need not wait for the correction. An exponent credit returns only when the correction takes the last slot of its entry. A mantissa credit returns when the correction takes the slot, and the issue may use it in the same cycle. Single beats keep all 16 reads of ctg_cube outstanding with D of 10 or more, and bursts need D of 16 at S = 12.

The fetch reads the list while its read index differs from COUNT. A start with work (ENABLE set and COUNT above 0) starts the parts, which clears the index, and is also the only start that loads COUNT. Between phases the index therefore sits at the COUNT it reached, and a phase without work leaves both as they are and reads nothing. Such a start loads only the ENABLE copies that gate the angle fields. The checker asserts that the index equals COUNT whenever the unit is neither busy nor stopped, and that no list read or cube request is made outside the phase, apart from the request held under a stop.

A mantissa beat that finds the mantissa queue empty is offered to the correction from the beat register, and it enters the queue only when the correction does not take it in that cycle. Otherwise a slot would wait one more cycle in the queue's output register. Each group of 32 mantissa bits picks the beat register or the queue head with its own kept copy of the queue's empty state, which the checker compares with the queue level.

The exponent byte of record index (p S + t) Nc + d sits at byte d mod 32 of its beat, except at Nc = 16, where an odd segment p S + t uses the upper 16 bytes. The nibble is the bin's half of the byte. The byte place goes into a small queue with each exponent request and is used for every beat of the request when it returns. At Nc = 16 bit 4 of the place is the half of slot 0, which is the parity of p S.

At Nc = 16 the receive state counts slots, not beats. A beat whose first slot is in the lower half also holds the next slot, unless its first slot is S - 1, and its queue entry keeps both nibbles with a flag. With p S odd, slot 0 sits alone in the upper half of the first beat, and with S + (p S mod 2) odd the last beat holds only slot S - 1 in its lower half. The correction takes the first nibble of an entry and then the second, and the entry leaves the queue with its last slot.

A detection enters the correction queue (list position and Doppler bin) when its first request is issued, and leaves it when the correction takes its last slot.

Correction
----------

The correction takes a slot when both beat queues and the detection queue have an entry and the detection's z bank is free. A detection claims the next of four z banks with its first slot and keeps it until the beamformer has issued its last row.

.. list-table:: Correction pipeline, one slot of 16 receivers per cycle
   :header-rows: 1

   * - Stage
     - Step
   * - 0
     - take, signed bin ds, calibration read of row t
   * - 1
     - m 2\ :sup:`min(E, 8)` for I and Q, ds STEP\ :sub:`t` mod 2\ :sup:`16`
   * - 2
     - calibration products (registered RAM output), twiddle lookups T(r) and T(256 - r)
   * - 3
     - calibration sums, twiddle signs by quadrant
   * - 4, 5
     - rounding constant, then the shift by 14 and sat\ :sub:`16`
   * - 6
     - rotation products, 16 x 18 bits
   * - 7
     - rotation sums
   * - 8, 9
     - rounding constant, then the shift by 16 and sat\ :sub:`16`, giving z

The sine table is the FFT's quarter-wave table, looked up twice per slot. Slots 2c and 2c + 1 form z row c of 32 channels, and the even slot waits in a register for the odd one. With S odd the upper half of the last row is written as zero, so those MAC lanes add nothing. The calibration RAM is one 12-entry RAM per receiver, each with its own copy of a table access, and the phase steps are 12 flops.

Beamformer
----------

The steering tables are 32 single-port RAMs of 3,072 words, one per MAC lane. Entry 192 a + v of table 5 (or 192 (a - 256) + v of table 6) is word 6 a + v div 32 of lane v mod 32, so vector a occupies rows 6 a to 6 a + 5 and its row c meets z row c. The sequencer walks vectors a = 0 to AZ_COUNT x EL_COUNT - 1 with azimuth and elevation counters beside a, so no division is needed, and reads rows 0 to ceil(S / 2) - 1 of each.

.. list-table:: MAC pipeline, one row per cycle
   :header-rows: 1

   * - Stage
     - Step
   * - 0
     - z and steering reads
   * - 2
     - registered RAM outputs
   * - 3
     - 128 products, W times z for the 32 lanes
   * - 4
     - lane sums, Re and Im
   * - 5 to 9
     - adder tree, one level per stage
   * - 10
     - accumulation over the rows of a vector, y complete after its last row
   * - 11 to 13
     - rounding constant, arithmetic shift by BEAM_SHIFT, sat\ :sub:`16`
   * - 14, 15
     - squares, then B = Re\ :sup:`2` + Im\ :sup:`2`

A detection takes at least four cycles of the sequencer. Shorter grids are padded with idle cycles, because the neighbour read-back reads one word per cycle.

Peak and neighbours
-------------------

The peak register takes a vector's B when it is the first of the detection or strictly larger than the peak, so the smallest index wins a tie. Every B is written into one of two power RAMs, the bank being the parity of the detection. A row holds the 24 reported bits of vectors 2k and 2k + 1 side by side and is written once, with the odd vector or with an even last vector, while the even vector's power waits in a register, so the RAM needs no write mask. The high half after an even last vector stays unwritten and is never read, because that vector is off the grid. With the last vector the peak and its place are copied into the read-back stage, which reads az - 1, az + 1, el - 1 and el + 1 in four consecutive cycles and writes the record into the result RAM when the last word returns. A neighbour off the grid is reported as 0. The next detection writes the other bank, and the one after it starts writing at least four cycles after this read-back began, because of the minimum detection length.

Abort
-----

The unit registers ``seq_be_abort`` at the port, once for the phase control and once for each of the fetch, the correction, the beamformer and the peak search, and acts on it from the next cycle. While the registered level is high no list read or request is issued and every queue, bank and pipeline is cleared. Read beats are still taken and dropped. A request already presented stays until ctg_cube takes it, and the request behind it in the buffer is dropped. The unit stays stopped after the abort level falls, until the next start, and no done pulse is given for the aborted phase. ``aoa_seq_idle`` rises when the request buffer is empty, no list read is in flight and no beat is in the beat register. A start must not come in the cycle after the abort falls, which the checker asserts.

In the first cycle of the stop the list entry read two cycles earlier still arrives, and it is dropped with the list queue, whose input is not ready under the clear. The checker allows a push without room in that cycle alone.

ctg_cube registers the abort at its port as well. It takes the held request in the stop's first cycle and drops it, and it drops the requests still in its request stages, so some requests taken before the stop get no beat. The fetch order checker keeps a request only when ctg_cube does and pairs the beats that still return with the oldest requests kept. Every beat of a stopped phase is back before the next start, and that start forgets the requests left waiting.

Throughput
----------

A detection costs ceil(16 S / 32) x AZ_COUNT x EL_COUNT cycles of the MACs, at least four. The fetch needs 2 S reads per detection, one per cycle, or S + 1 at Nc = 32 and 16. With T cycles from a read's issue to its beat, a detection takes the larger of 2 S T / 16 cycles (16 reads outstanding at ctg_cube) and S (T + 10) / D cycles (the mantissa credits). At Nc = 32 and 16 the first limit becomes (S T + sum over the exponent bursts of T + 1.5 (beats - 1)) / 16 cycles, each beat taking about 1.5 cycles at 8 GB/s. At S = 12, Nc = 16 and T = 60 that is about 49 cycles, below the 52.5 cycles of the mantissa credits. The four z banks let the correction run up to three detections ahead of the MACs, which covers the correction latency of about 12 cycles for short grids.

.. list-table:: AOA cycles in the unit testbench
   :header-rows: 1

   * - Case
     - S
     - Grid
     - Detections
     - Latency (cycles)
     - Bound per detection
     - Measured per detection
   * - DR5
     - 1
     - 16 x 1
     - 1,024
     - 40 to 100
     - 16 (MAC)
     - 16.12 (16,507 cycles against 16,384)
   * - mac_bound
     - 12
     - 8 x 4
     - 20
     - 64
     - 192 (MAC)
     - 198.1
   * - fetch_bound
     - 12
     - 4 x 4
     - 40
     - 64
     - 96 (MAC)
     - 99.05
   * - s12_grid512
     - 12
     - 512 x 1
     - 3
     - 10 to 40
     - 3,072 (MAC)
     - 3,106
   * - tiny_grid
     - 1
     - 1 x 1
     - 40
     - 5 to 20
     - 4 (minimum length)
     - 5.47

The figures are from ``make -C dv/unit/aoa test`` on commit 603040f. The cases at Nc = 16 with S = 12 gained from the exponent bursts: fetch_bound and mac_bound took 99.2 and 198.4 cycles a detection on the RTL of 731ebdc, where the 24 single reads of a detection also bound the fetch at 96 cycles, and s12_grid4x4 went from 115.0 to 108.5. The cases at S = 1 are unchanged, because a burst of one beat is the single read.

The testbench memory has no read limit of its own, so up to D + 32 = 48 beats can be outstanding there, where ctg_cube would keep 16 bursts.

The fixed cost of a phase is the first list read, the first fetch latency, the correction and the MAC pipeline, and the read-back, about 40 cycles plus one memory latency. In the full-build DR5 case (R = 1,024, 1,024 detections) AOA_CYCLES read 16,493 against 16,384 MAC cycles.

The full-build cases of target 4 on small grids were run with ``make -C dv/tests run-case`` (seed 1) on commit 8f6c0b4 and again with the two changes of the mantissa credit loop described below.

.. list-table:: Target 4 with one steering vector, S = 12 and 1,024 detections
   :header-rows: 1

   * - Case
     - Nc
     - AOA_CYCLES before, after
     - Per detection before, after
     - Latency before (cycles)
     - Latency after (cycles)
     - Bound
   * - angle_ar1_fetch_s12_one_vector
     - 32
     - 57,355, 56,534
     - 56.0, 55.2
     - 458,146 (99.7 %)
     - 457,325 (99.6 %)
     - 459,296
   * - angle_ar1_fetch_s12_nc16_one_vector
     - 16
     - 54,195, 53,188
     - 52.9, 51.9
     - 456,406 (99.4 %)
     - 455,399 (99.2 %)
     - 459,296

At these sizes the mantissa credits set the rate. A credit is held from the issue of its request to the take of its slot, about 75 cycles at Nc = 32 before the changes (56.0 cycles a detection times D / S). About 61 of them pass between the address and the last data at the memory port, and most of the rest in the request and beat registers of ctg_cube and the fetch. Two cycles of the loop were spent in the fetch itself, and both are removed:

* The issue uses a credit in the cycle that the correction returns it, rather than a cycle later from the credit register. This alone gave 457,736 and 455,902 cycles.
* A mantissa beat that finds the queue empty goes to the correction from the beat register (see Fetch), rather than a cycle later from the queue's output register.

Together they take 0.8 and 1.0 cycles off each detection. ``make synth-unit SYNTH_UNIT=ctg_aoa_fetch`` gives 27,151 cells before and 27,696 after at the shipped size, 545 more for the select of the 256 mantissa bits, its eight kept copies and the level arithmetic, and 7,922 and 8,023 at the reduced size (QUEUE_DEPTH 2, MANTISSA_W 16), all with positive setup slack at WC and hold slack at BC. The reduced unit after the changes has 70,121 cells, +922.4 ps of setup at WC (a rotation product of the correction) and +5.4 ps of hold at BC, and the worst path from the beat register, through the take of the correction into the credits, has +1,638.6 ps. A third change was tried and left out: the exponent burst was issued first in each detection, so that it leaves while the fetch waits for mantissa credits. It gave exactly the same cycle counts in both cases, on top of the first change alone and of both. ctg_cube kept 15.2 reads outstanding on average at Nc = 32 and 14.7 at Nc = 16 before the changes, and keeps 15.4 and 15.0 after them, so its limit of 16 is now close to setting the rate too.

At Nc = 16 ctg_cube issued 13,344 reads, 13.0 a detection. With single exponent beats the same case took 90.1 cycles a detection and 494,433 cycles (107.7 %).

At Nc of 64 and more the exponents are still read as single beats, so a detection takes 24 reads at S = 12. Two cases run the lattice at Nc = 64. ``angle_ar1_fetch_s12_nc64_one_vector`` has R = 128, whose 2,048 peaks fill the list with the nearest 1,024, and ``angle_ar1_fetch_s12_nc64_r64_one_vector`` has R = 64 (N = 128), whose 1,024 peaks give the same DOPPLER phase as the Nc = 32 case. We ran them with ``make -C dv/tests run-case`` (seed 1) on commit 04e819e, together with the cases at Nc = 32 and 16.

.. list-table:: Target 4 with one steering vector, S = 12 and 1,024 detections, on commit 04e819e
   :header-rows: 1

   * - Case
     - R
     - Nc
     - Read bursts
     - AOA_CYCLES
     - Per detection
     - Latency (cycles)
     - Bound
   * - angle_ar1_fetch_s12_nc16_one_vector
     - 256
     - 16
     - 13,344
     - 53,188
     - 51.9
     - 455,400 (99.2 %)
     - 459,296
   * - angle_ar1_fetch_s12_one_vector
     - 128
     - 32
     - 14,336
     - 56,534
     - 55.2
     - 457,326 (99.6 %)
     - 459,296
   * - angle_ar1_fetch_s12_nc64_one_vector
     - 128
     - 64
     - 24,576
     - 93,774
     - 91.6
     - 888,101 (99.6 %)
     - 891,834
   * - angle_ar1_fetch_s12_nc64_r64_one_vector
     - 64
     - 64
     - 24,576
     - 93,774
     - 91.6
     - 494,693 (107.7 %, missed)
     - 459,296

At Nc = 64 the 16 reads outstanding, not the credits, set the rate. ctg_cube kept 15.5 reads outstanding on average at 59.0 cycles from address to last data, close to the estimate of 90.0 cycles a detection. At R = 128 the case meets the bound with 3,733 cycles to spare, because from Nc = 32 the 10 % margin on the DOPPLER term grows by 39,322 cycles and AOA_CYCLES by 37,240. Every cycle added to a read's round trip costs about 1.5 cycles a detection there (24 reads at 16 outstanding), so three more cycles would exceed the bound. At R = 64 the DOPPLER phase is that of the Nc = 32 case and the fetch takes 37,240 cycles more, so the bound is missed by 35,397 cycles, with the write-back, map and list equal to the model. A full list at Nc of 64 and more with one vector then misses target 4 for R Nc below about 8,000. The fetch already keeps ctg_cube's 16 reads outstanding, so only fewer reads a detection at Nc of 64 and more (an exponent request over the S slots, whose bytes sit Nc / 32 beats apart) or more reads outstanding at the memory port would close it, and both change the specification. A strided burst of 2 S - 1 beats at Nc = 64 would bring about 58 cycles a detection by the estimate above, still about 1 % above the bound at R = 64.

Both cases are in the CI set. They took 234 s and 59 s on shared cores, and the case at R = 64 is listed as a known issue.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Words x bits
     - Wrapper
   * - steering vectors
     - 32 x (3,072 x 32)
     - ``ctg_ram_sp``
   * - calibration
     - 16 x (12 x 32)
     - ``ctg_ram_sp``
   * - z banks
     - 24 x 1,024
     - ``ctg_ram_1r1w``
   * - beam powers
     - 2 x (256 x 48), one per power bank, two vectors a row
     - ``ctg_ram_1r1w``
   * - angle results
     - 1,024 x 160
     - ``ctg_ram_1r1w``
   * - mantissa beats
     - 16 x 256
     - ``ctg_fifo_sync``
   * - exponent entries
     - 32 x 9
     - ``ctg_fifo_sync``

Synthesis
---------

We ran the unit alone through the project's ASAP7 synthesis and pre-placement timing (ideal clocks, no wires, slow corner, 2,604 ps). It took 52 minutes and gave 219,500 um\ :sup:`2` of cell area, with every RAM above 4,096 bits on macros. The 258 failing setup endpoints (worst slack -10.9 ns) all start at one flop of the vector index in the last MAC stage, whose net has a fanout of 130 into the power RAM's write masks and the peak registers, and reach their endpoint through two gates. No endpoint fails without a net of fanout over 32. Placement and its buffering were not run.

Large loads
-----------

We then measured the fanout of every flop-driven net in a quick Yosys synthesis of the unit alone (read_slang with the ASAP7 macro define, ``synth -flatten``, no technology mapping to the library), and split the largest loads with registered copies. Each copy sits in its own ``(* keep *)`` block, because Yosys merges equal flops otherwise. The copies are equal to the signal they replace in every cycle, so the unit is unchanged cycle for cycle (the cycle counts of every unit case are identical). The checker compares the valid copies and the power RAM write copies with their originals.

* The beamformer loads every word of the MAC datapath on its own copy of the stage valid: a group copy per eight lanes at stage 1, a copy per product word, one per Re and Im part of each adder node, and one per part behind the tree.
* The correction has a copy of the stage valids per receiver and part (I or Q) for stages 1 to 10, with the odd-slot flag at stage 10, and per-receiver copies of the exponent and of the stage-6 twiddle. The cosine and sine lookups each have their own copy of the phase.
* The power RAM is split into one RAM per power bank, and the beamformer registers a write enable and a row for each bank from the stage before the last.
* The table read-backs pick the lane or receiver with a registered one-hot pick instead of an index.
* Every 32-bit chunk of the angle fields has its own copy of the frame's ENABLE, which gates the result RAM output.

.. list-table:: Flop-driven nets of the unit by fanout
   :header-rows: 1

   * - Build
     - Nets
     - Above 32
     - Above 64
     - Above 128
     - Worst
   * - before
     - 32,317
     - 3,102
     - 163
     - 102
     - 4,098 (beamformer product valid)
   * - beamformer and power RAM
     - 32,619
     - 3,263
     - 162
     - 96
     - 2,178 (correction stage valid)
   * - all changes
     - 33,610
     - 3,390
     - 159
     - 38
     - 933 (mantissa queue read address)

.. list-table:: Largest nets before and after
   :header-rows: 1

   * - Net
     - Before
     - After
   * - beamformer stage valids
     - 4,098
     - 43
   * - correction stage valids
     - 2,178
     - 102 (stage 2 valid), copies up to 69
   * - twiddle at stage 6
     - 545
     - 39
   * - exponent at stage 1
     - 544
     - 34
   * - steering table read lane
     - 703
     - 34
   * - calibration table read lane
     - 304
     - 33
   * - angle field read and ENABLE
     - 161
     - 33
   * - power RAM write vector
     - 130
     - none (rows written whole, see below)
   * - phase at stage 2
     - 126
     - 101

The count above 32 grows because most of those nets are multiplier operands (steering and z words, calibrated samples) with 33 to 43 loads each, and every new copy adds a few more of that size. The count above 64 hardly falls, because 32 lanes of the steering RAM wrapper each keep a read bank select of 129 loads.

The following nets were not changed, because they sit in the shared wrappers or need more than a copy:

* The read address of the mantissa beat queue (933), its read valid (258) and the read address of the detection queue (167), in the common synchronous FIFO.
* The read bank select of every steering RAM (129 loads per lane), in the single-port RAM macro wrapper.
* The exponent place at the head of its queue (166), which selects a byte of the 256-bit beat. At Nc = 16 it also selects the second slot's byte from the upper half, and this net was not counted again.
* A combinational net of 1,294 loads after technology mapping, which we did not trace.

The unit was synthesized again through the ASAP7 flow on its own at commit c16f3a2 (``syn/run.sh synth`` with DESIGN_NAME=ctg_aoa, OpenSTA before placement). The only failing paths then left were those of the power RAM's write vector, whose bit 0 drove the folded write masks of the macros (128 failing endpoints, worst -274 ps, in the peak block alone). Rows of two whole vectors removed the masks, the beamformer registers a write enable, an 8-bit row and a pair flag per bank in ``(* keep *)`` flops, and the correction loads its stage-1 words every cycle instead of on the take, which moved about 330 loads off it. The unit then has 624,652 cells, 219,851 um\ :sup:`2` and 435 macros, no failing endpoint, worst setup slack +334 ps at WC (the BEAM_SHIFT setting through the rounding adder, entering with the port budget) and hold +5.4 ps at BC. The cycle counts of the unit cases and ``make target4`` (4,730,913 cycles) did not change. Placement was not run.

A unit run drives its inputs ideally, so the loads of the input ports were counted on the netlist of the unit alone (see :doc:`../synthesis`). ``seq_be_abort`` reached about 14,700 flops in the same cycle, ``cube_aoa_rd_beat_valid`` about 4,800, and ``seq_aoa_start``, ENABLE and ``cfar_out_count`` about 6,000 each through the start of the parts. The abort is now registered once for the phase control and once per part (see Abort), each read beat is registered in the fetch, and the fetch, the correction and the beamformer start from their own registered copy of the start, a cycle after the phase control. The settings and COUNT hold through that cycle. NUM_SLOTS and LOG2_CHIRPS, which reached about 1,000 flops, are registered once for each part that uses them, since they hold from the back end's start. The phase takes one cycle more for the start and a cycle more per read round trip in the credit loop.

A second count found three more inputs above 32. AZ_COUNT and EL_COUNT reached 182 flops through the vector counters of the beamformer and the peak search, and each of those parts now takes its own registered copy. ``out_aoa_rd_valid`` loaded 53 pins (the read enable of the result RAM and the output stage) and its index reached 64, and the read and its index are now registered at the port, with the fields gated straight from the RAM output, so ctg_out_list still sees them two cycles after its read. ``aoa_cube_rd_req_ready`` reached 828 flops through the issue of the fetch, which the request buffer above removes without a cycle per detection. After these changes the largest reach of any input other than ``seq_aoa_start`` (22 direct loads, 24 reached, the start copies) is 21, ``out_aoa_rd_valid`` and its index load one flop each, ``aoa_cube_rd_req_ready`` reaches 5 flops and ``seq_be_cfg`` 10 (ENABLE).

We counted every input again with ``make loads LOADS_UNIT=ctg_aoa`` on commit 04e819e, which has the shorter mantissa credit loop of commit 2150a7b. No input reaches more than 32 flops or macro pins in the same cycle, so nothing was changed. The table gives the largest bit of each port.

.. list-table:: Input loads of ctg_aoa on commit 04e819e
   :header-rows: 1

   * - Input
     - Largest bit
     - Direct loads
     - Same-cycle reach
   * - ``seq_aoa_start``
     - 0
     - 22
     - 24
   * - ``seq_aoa_table_select``
     - 0
     - 3
     - 21
   * - ``seq_aoa_table_index``
     - 14
     - 2
     - 12
   * - ``seq_be_cfg``
     - 25 (ENABLE)
     - 6
     - 10
   * - ``seq_aoa_table_req``
     - 0
     - 3
     - 9
   * - ``seq_aoa_table_wdata``
     - 0
     - 7
     - 7
   * - ``seq_aoa_table_write``
     - 0
     - 6
     - 6
   * - ``cfar_out_count``
     - 0
     - 2
     - 6
   * - ``seq_be_abort``
     - 0
     - 5
     - 5
   * - ``cfar_out_rd_entry``
     - 55 (bit 0 of the Doppler bin)
     - 5
     - 5
   * - ``aoa_cube_rd_req_ready``
     - 0
     - 1
     - 5
   * - ``seq_be_frame``
     - 3 (buffer)
     - 2
     - 2
   * - ``cube_aoa_rd_beat_valid``
     - 0
     - 1
     - 1
   * - ``cube_aoa_rd_beat``
     - 0
     - 1
     - 1
   * - ``out_aoa_rd_valid``
     - 0
     - 1
     - 1
   * - ``out_aoa_rd_index``
     - 0
     - 1
     - 1
   * - ``cfar_out_rd_valid``
     - 0
     - 0
     - 0

``cfar_out_rd_valid`` loads nothing, because the fetch knows from its own read pipe when an entry returns.

Reduced size
------------

Two top parameters build the unit smaller for a layout run, so that every submodule and the paths between them are placed and routed at a size the machine can take. Their defaults are the shipped size, which the builds and the top-level cases use.

.. list-table:: Top parameters of ctg_aoa
   :header-rows: 1

   * - Parameter
     - Default
     - What it sizes
   * - ``MACS``
     - 32
     - complex MACs of the beamformer, lanes of a z row and steering RAMs, and through MACS / 2 the receivers that the correction decodes per slot, its calibration RAMs and the mantissa bits kept of a beat (8 MACS)
   * - ``MANTISSA_QUEUE_DEPTH``
     - 16
     - D, the mantissa beats in the queue and their credits

MACS must be a power of two from 2 to 32 and MANTISSA_QUEUE_DEPTH from 2 to 16. A z row still holds two slots, so a detection keeps six rows and the steering tables keep their entry layout. Lane l of a reduced row holds receiver l of the even slot for l < MACS / 2 and receiver l - MACS / 2 of the odd slot above that, which is lane l + 16 - MACS / 2 of the full row. Table accesses to the receivers left out reach no RAM, but they are still answered, and a read of them returns zero. The adder tree keeps its five stages, and a node without a second child passes its first on, so the MAC pipeline is that of the full width. The reduced unit therefore gives the angle fields that the shipped unit gives with zero calibration for receivers MACS / 2 to 15.

The bound checkers take the same parameters. They compare every lane and receiver copy that is built, and the fetch order checker compares the mantissa bits that the fetch keeps.

The unit suite builds the testbench a second time with MACS 2 and MANTISSA_QUEUE_DEPTH 2 and runs eight of its cases on that build (the ``reduced_`` cases), with the checkers bound. The calibration and steering entries of receivers 1 to 15 are written as in the other cases and must read back as zero, and the expected fields leave those receivers out.

``make synth-unit SYNTH_UNIT=ctg_aoa SYNTH_PARAMS="MACS 2 MANTISSA_QUEUE_DEPTH 2"`` on commit 0367071 with NUM_CORES=2 (248 s of synthesis) gave the following before placement.

.. list-table:: ctg_aoa at MACS 2 and MANTISSA_QUEUE_DEPTH 2
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 69,081, of which 7,655 flops
   * - area
     - 25,214 um\ :sup:`2`, macros included
   * - macros
     - 52 (24 fakeram7_256x32 for the steering tables, 4 fakeregfile_128x64 for the power RAMs and 24 for the result RAM)
   * - worst setup slack, core_clk at WC
     - +965.7 ps, no failing endpoint (a beam power square)
   * - worst hold slack, core_clk at BC
     - +5.4 ps

The unit stays above 40,000 cells at its smallest size, because the multipliers remain. At MACS 2 the correction has eight for its one receiver, the two MACs have four each, and the squares of the beam power and the phase step add three, 19 in all. In a generic Yosys synthesis of the unit (read_slang and ``synth``, not mapped to the library) MACS 4 has 39,463 cells more than MACS 2, for one receiver and two MACs more, which hold 16 multipliers. A smaller unit would need a z row of one slot or a correction that spends several cycles on each receiver, which changes the datapath and not only its size.

The same run on commit 8f6c0b4, after the exponent bursts at Nc = 16, gave 70,708 cells, 25,410 um\ :sup:`2`, the same 52 macros, +1,029.0 ps of setup at WC and +5.4 ps of hold at BC. The unit therefore goes through layout part by part. Each part synthesized alone at this size is below 40,000 cells, the largest being the beamformer with 36,366 cells and the correction with 23,992 (see :doc:`../synthesis`, Reduced sizes for layout).

The input loads were counted on the same commit. ``make loads LOADS_UNIT=ctg_aoa`` counts the shipped size, because the load counter takes no top parameters, and gave a largest reach of 24 (``seq_aoa_start``, 22 direct loads) as before. The counter's netlist steps run by hand with MACS 2 and MANTISSA_QUEUE_DEPTH 2 given to read_slang also gave 24 for ``seq_aoa_start``, and at most 12 for every other input. With the exponent bursts at Nc = 16 (commit 603040f) ``make loads LOADS_UNIT=ctg_aoa`` again gave 24 for ``seq_aoa_start`` and at most 21 for every other input, and the read beat and its valid each load one flop at the port. On commit 429f7cf, where COUNT loads only with a start that has work, ``make loads LOADS_UNIT=ctg_aoa`` gave 24 for ``seq_aoa_start`` (11 direct loads), 21 for ``seq_be_cfg`` and 17 for ``cfar_out_count``.

Verification
------------

The unit testbench drives the unit with a memory model that answers each request after a random or fixed latency in request order, with every beat of a burst. The model acts on an abort as ctg_cube does, a cycle after the port: it takes and drops every request while the abort lasts, and drops the beats of the requests taken in the four cycles before, which would still be in ctg_cube's request stages. The testbench also drives a list with repeated detections and detections at the last map row and the last Doppler bin, and random tables loaded through the table port with a read-back of some entries. The expected angle fields are computed in the testbench from :doc:`../backend`, and every field of every detection is compared. The shift is chosen per case so that the largest beam just fits 16 bits, and moved down for the saturation case. A list read, or a cube request that the model keeps, while ``aoa_seq_busy`` is low fails the case. Every checker of the unit is bound, the fetch order checker included.

.. list-table::
   :header-rows: 1

   * - Case
     - What it covers
   * - s1_grid16, s3_grid32x8, s12_grid512, s2_grid1x512, s12_grid4x4, s5_edges
     - slot counts 1 to 12, Nc = 16 to 256, grids 16 x 1, 32 x 8, 512 x 1 (table 6), 1 x 512, 4 x 4 and 3 x 3, peaks on the grid edges, odd and even S
   * - ties
     - steering vectors that repeat every three, so equal powers are common
   * - saturate
     - a shift three below the fitting one, so many beams saturate
   * - errors
     - 6 % of the beats are error beats with zero data
   * - abort
     - an abort 400 cycles into the phase with reads in flight, then a full phase
   * - disabled
     - a frame with ENABLE clear after one with angles, whose fields read zero
   * - tiny_grid, dr5, fetch_bound, mac_bound
     - the throughput figures above
   * - s12_burst_errors
     - exponent bursts at S = 12 and Nc = 32, with 4 % error beats inside and outside the bursts
   * - errors, s12_grid4x4, ties
     - exponent bursts at Nc = 16 of two beats at S = 3 with p S odd and even, six at S = 12 and one at S = 2
   * - idle_phases
     - phases with COUNT 0 and with ENABLE clear (COUNT 7 to 40, fields read zero) after phases with angles and after an abort, each followed by 2,000 cycles without a read, at S = 1 and Nc = 16
   * - abort_offsets
     - aborts 1 to 8, 12, 20, 33, 64, 97, 131, 170 and 205 cycles after the start, each followed by a phase with angles, at S = 2, Nc = 16, a 2 x 2 grid and a memory latency of 58 cycles, so that aborts meet the first list reads, a list entry arriving in the stop's first cycle and requests in ctg_cube's stages
   * - reduced_s3_grid32x8, reduced_s12_grid512, reduced_s5_edges, reduced_errors, reduced_abort, reduced_s12_burst_errors, reduced_idle_phases, reduced_abort_offsets
     - the same cases on the build with MACS 2 and MANTISSA_QUEUE_DEPTH 2, receivers 1 to 15 left out (see Reduced size)

The table refusal while busy (SLVERR) is a property of ctg_seq and is not exercised by the unit testbench.

The fetch proof has tasks at Nc = 64 (S = 1), Nc = 32 (S = 2 and 3) and Nc = 16 (S = 2 and 3). At Nc = 16 and S = 3 both parities of p S occur, so the proof covers a first beat with slot 0 alone and a last beat with slot S - 1 alone. The proof gives every nibble of an exponent beat the same value and leaves the byte choice out. The fetch order checker, bound in the unit testbench and the full build, therefore compares the exponent of every slot taken with the nibble of its own beat, at byte d, or at Nc = 16 at byte d of the half of segment p S + t. A copy of the fetch that took the second slot's byte from the lower half failed ``angle_target4_reduced`` (S = 4, Nc = 16) at that assertion.
