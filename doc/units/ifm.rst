ctg_ifm
=======

ctg_ifm sits between ctg_adc and ctg_rfft on ``core_clk``. It pairs every chirp with its descriptor, finds interference hits per lane against a running threshold, blanks them with the programmed taper, and counts hits per lane and frame. The arithmetic is the one in :doc:`../datapath`, bit for bit. Within a chirp it takes one beat per cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``core_clk``, ``core_rst_n``
     - in
     - 1
     - clock and synchronized reset
   * - ``cfg_bank0``, ``cfg_bank1``
     - in
     - ``ctg_fe_cfg_t``
     - both banks, only the ifm part is used
   * - ``seq_fe_flush``
     - in
     - 1
     - flush level from ctg_seq
   * - ``adc_ifm_valid``, ``adc_ifm_ready``, ``adc_ifm_beat``
     - in, out, in
     - ``ctg_beat_t``
     - beats from ctg_adc
   * - ``tmg_ifm_desc_valid``, ``tmg_ifm_desc_ready``, ``tmg_ifm_desc``
     - in, out, in
     - ``ctg_desc_t``
     - descriptors from ctg_tmg
   * - ``ifm_rfft_valid``, ``ifm_rfft_ready``, ``ifm_rfft_beat``
     - out, in, out
     - ``ctg_beat_t``
     - blanked beats to ctg_rfft
   * - ``ifm_rfft_chirp_valid``, ``ifm_rfft_chirp_ready``, ``ifm_rfft_chirp``
     - out, in, out
     - ``ctg_chirp_t``
     - chirp status, after the chirp's last beat
   * - ``ifm_seq_chirp_start``, ``ifm_seq_start_gen``
     - out
     - 1, 8
     - pulse for every descriptor taken from the FIFO, with its generation
   * - ``ifm_seq_chirp_drop``, ``ifm_seq_chirp``
     - out
     - 1, ``ctg_chirp_t``
     - pulse for every chirp discarded, with its status
   * - ``ifm_seq_hits_valid``, ``ifm_seq_hits``
     - out
     - 1, 16 x 16
     - hit counts of the last frame whose last chirp passed, lane *r* at [16 *r* + 15 : 16 *r*]
   * - ``ifm_seq_idle``
     - out
     - 1
     - nothing held, no chirp open, and neither crossing FIFO offers anything
   * - ``ifm_seq_busy``
     - out
     - 1
     - the taper table is in use
   * - ``ifm_seq_take``, ``ifm_seq_take_desc``, ``ifm_seq_take_last``
     - out
     - 1, ``ctg_desc_t``, 1
     - taps for the last-beat stamp: a chirp opens with this descriptor, and, one cycle later than the event, a last sample entered the detection
   * - ``seq_ifm_table_req``, ``seq_ifm_table_write``, ``seq_ifm_table_index``, ``seq_ifm_table_wdata``
     - in
     - 1, 1, 4, 16
     - taper table access, a write lands one cycle after its request
   * - ``ifm_seq_table_rvalid``, ``ifm_seq_table_rdata``
     - out
     - 1, 16
     - read data, two cycles after a read request

Every other ``ifm_seq_*`` output is registered. The first two taps are formed from flops of this unit in the cycle of the event. ``ifm_seq_chirp`` of a dropped chirp carries its descriptor with every status flag clear.

Pipeline
--------

Beats and descriptors first enter input registers. The beat register is refilled in the cycle it is taken, and a spare register behind it holds a beat that arrives while the beat register is held. A beat in the spare moves into the beat register as soon as that is free, ahead of the port. ``adc_ifm_ready`` is a flop of its own that is high exactly while the spare is empty, so the ready reaches the beat FIFO of ctg_adc straight from a flop and no path runs from the admission logic of this unit into the FIFO's output register. The FIFO offers at most one beat every second cycle, so the spare costs no rate. One descriptor is held, taken from its FIFO only while the register is empty (``tmg_ifm_desc_ready`` is the inverted valid flop). The flush level is registered too. Every admission decision is therefore formed from flops of this unit, so no path runs from the descriptor FIFO through this unit into the beat FIFO's output register, and the flush reaches the unit one cycle late.

A beat is accepted into four stages: input register, magnitudes, envelope, and hit decision. The hit decision updates the lane's running average in the same cycle, because the next sample of the lane may follow in the next cycle. The threshold test e > max(MIN, (a FACTOR) >> 4) is evaluated as e > MIN and 16 e > a FACTOR, so the loop through a holds one 16 x 8 multiply and one compare, with the average update beside it.

The hit decision feeds a delay line of 32 slots. The samples of all lanes (512 bits per slot) sit in a ``ctg_ram_1r1w`` of 32 words addressed as a ring, and the hit bits and flags sit in flops. The line advances once per sample. The tap is always 31 slots behind the input, the largest GUARD + TAPER_LEN, so when a sample reaches the tap every hit within 31 samples after it is in the line. This holds for every setting and needs no change of tap between chirps.

Five more stages follow the tap:

#. distance to the nearest hit among the 31 newer slots, by a tree of pairwise picks;
#. nearest hit on either side, with a per-lane counter of the distance since the last hit behind, restarted by the first sample of each chirp;
#. weight from GUARD, TAPER_LEN and the taper table;
#. product of sample and weight (16 x 17 bits);
#. rounding half and saturation.

Results go into a 16-entry ``ctg_fifo_sync`` toward ctg_rfft. Nothing inside the unit is stalled by ``ifm_rfft_ready``. Instead, beats are accepted, and the line drains after a chirp, only while the FIFO holds three beats or fewer. That leaves room for everything in the ten stages between input and FIFO.

The FIFO is read into a two-entry output buffer (``ctg_skid_buffer``) that drives ``ifm_rfft_valid`` and ``ifm_rfft_beat``. The FIFO is read whenever the entry to be written next is free, which the entry flags show, so ``ifm_rfft_ready`` never reaches the FIFO, and beats still leave in consecutive cycles. It reaches the buffer's state, kept once per 72 data bits (eight groups for a beat of all lanes), and the count of chirps whose last beat has left. The buffer adds one cycle to the path and two beats of room that the FIFO level does not count, so the admission limit stays on the safe side.

Chirps
------

A chirp starts when its first beat and a descriptor are both held. The unit waits for the descriptor if it is late. A closing descriptor (``close`` set) has no beats. It starts a chirp on its own, ahead of any held beat, which always belongs to a later descriptor, and the unit feeds one zero sample flagged first and last into the detection in place of a beat. The descriptor selects bank ``generation[0]`` for the whole chirp, in every stage. The detection stages read ENABLE, AVG_SHIFT, FACTOR and MIN from registers that load the selected bank in every cycle, so the bank inputs are not on the running-average loop. The registers hold the chirp's bank from the cycle before its first beat reaches the average.

Both banks enter the unit through registered copies, one for the detection and one for the blanking, so a bank input bit loads two flops. The copies follow the ports one cycle late. ctg_seq writes a bank only while no chirp in the front end uses it, and the first chirp of the new generation reaches this unit through both crossings many cycles later, so the delay is never seen.

After a chirp's last sample the line keeps advancing on its own, one slot per cycle, until that sample reaches the tap. The next chirp's first beat is taken only once this drain is over, so the line never holds two chirps and needs no separation between them. The drain takes 35 cycles after the last beat is accepted. Chirps are at least 16 ADC cycles (123 core cycles) apart at the input, so the wait only appears when ctg_ifm has fallen behind.

The chirp status (descriptor, ``ifm_hit``, ``chirp_overrun`` clear) is queued when the chirp's last sample has been judged. Once the chirp's last beat has been taken, the status moves into an output register that loads only while it is empty, and it is offered to ctg_rfft from the cycle after that, two cycles after the last beat was taken. ``ifm_rfft_chirp_ready`` therefore reaches only the register's valid flag. The status queue holds four chirps, and a new chirp is started only while there is room for its status.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - beats per cycle within a chirp
     - 1
   * - beat leaving the crossing FIFO to its acceptance, unit not waiting
     - 1 cycle
   * - last beat accepted to last beat at ``ifm_rfft_valid``
     - 43 cycles (42 measured before the output buffer, which adds one)
   * - wait for the next first beat after a last beat
     - up to 36 cycles

Hit counts and table
--------------------

A chirp of one sample, a marker from ctg_adc or a close, leaves the running averages unchanged, following :doc:`../datapath`. The detection recognizes it by a sample that is both first and last, which no chirp of N >= 128 samples has, and its zero envelope never hits.

Each lane counts its hits, saturating at 65535. The counts restart with the first sample of a chirp whose descriptor has FIRST_OF_FRAME set. The counts after the last sample of a chirp with LAST_OF_FRAME set are kept in the register that drives ``ifm_seq_hits``, and ``ifm_seq_hits_valid`` pulses one cycle later. A chirp whose last sample has been judged is always delivered, so the counts are published there and not when its status leaves, which can be after the last chirp of the next frame has been judged.

The taper table is 16 flops of 16 bits, because all lanes read their own entry in every cycle. It reads 0 after a core reset. Each group of four entries registers its own copy of the write request (enable, entry and data), so a table port input reaches four copy flops and no entry flop, and a write lands one cycle after its request. A read registers its request and entry first and picks the entry a cycle later, so the data returns two cycles after the request. ctg_seq performs one register access at a time, so a read never follows a write in the next cycle, and the checker asserts it. ``ifm_seq_busy`` is high from the second cycle after the first beat of a chirp with ENABLE set is taken until the last slot of that chirp has read the table. The first table read comes at least 35 cycles after the first beat, so a write that ctg_seq allows on a low ``ifm_seq_busy`` always lands before it.

Flush and lost beats
--------------------

The unit keeps descriptors and chirps paired through flushes and lost beats:

* When ``seq_fe_flush`` is seen inside a chirp whose last beat has not arrived, the chirp is dropped and reported. Its beats inside the unit are discarded and the running averages return to their values at the start of the chirp. Beats of the chirp that have already left for ctg_rfft form a prefix without a last beat and without a status.
* While ``seq_fe_flush`` is high and no chirp is open, every descriptor offered is taken and reported as dropped, and every beat is discarded. A descriptor whose chirp never opened is cleared out this way too.
* A first beat that arrives inside a chirp drops the open chirp, because the rest of it was lost on the way, and then starts a new chirp.
* A middle beat that arrives outside a chirp belongs to a chirp whose first beat was lost. It takes that chirp's descriptor, the chirp is reported as dropped, and its beats are discarded up to its last beat. After a drop, a flush or a reset, such beats are discarded without taking a descriptor.
* A closing descriptor is taken without a beat and becomes a chirp of one zero sample, which ctg_rfft flags CHIRP_OVERRUN and SAMPLES_LOST.

ctg_adc closes a chirp that lost beats with a zero beat and sends a marker for one that lost its first beat, so the last two rules only act after a reset or a flush.

A chirp whose last beat has been accepted is always delivered, flush or not. ``ifm_seq_idle`` is high when no chirp is open, no beat or status is held (output buffer and status register included), both input registers and the spare are empty and neither crossing FIFO offers a beat or a descriptor. ctg_seq ends an abort only on it, after the ADC side has stopped writing, so nothing of the aborted run is left to pair with a descriptor of the next run.

Input loads
-----------

The loads of every input come from ``make loads LOADS_UNIT=ctg_ifm``, the load counter of :doc:`../synthesis`, which gives the direct loads of the largest bit of each port and the flop and macro pins it reaches in the same cycle. On commit 04e819e no input reaches more than 30 pins. The largest after ``ifm_rfft_ready`` is ``tmg_ifm_desc_valid`` with 11. One input changed with the output buffer's wider groups (574d9cb), and the counts before are from its parent, commit 3bd1586:

.. list-table::
   :header-rows: 1

   * - Input
     - Before (direct, reach)
     - After (direct, reach)
     - Change
   * - ``ifm_rfft_ready``
     - 11, 39
     - 8, 30
     - the output buffer keeps its state once per 72 data bits instead of 48 (574d9cb)

Reduced size
------------

The parameter LANES of ``ctg_ifm`` (16 by default, which the builds use) builds only the first LANES lanes, so that a synthesis or layout run of the unit alone stays small. Every submodule is kept. The input and spare registers, the detection, the delay line RAM, the blanking and the output FIFO and buffer carry only the lanes built, and the other lanes of ``ifm_rfft_beat`` and ``ifm_seq_hits`` read zero.

Checker
-------

``ctg_ifm_checker`` is bound to the unit. It binds ``ctg_handshake_checker`` to both output channels and asserts:

* the output FIFO and the status FIFO are never written while full;
* a chirp status is released only when it is queued;
* outside a flush a descriptor other than a close is taken only together with a beat, and a close never with a first beat;
* a descriptor leaves the input register only when one is held;
* a chirp starts only with the line drained;
* a drop happens only inside a chirp;
* a beat is taken from the crossing only while the spare is empty, and the spare is held only behind a held beat;
* when a flush ends, both input registers and the spare are empty and neither crossing FIFO offers anything;
* the taper table is never read in the cycle after a write;
* the taper table is not written in a cycle where a lane reads it;
* both copies of each bank hold the port value of the cycle before.
