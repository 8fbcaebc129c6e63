ctg_adc
=======

ctg_adc takes the 16 receive lanes on ``adc_clk``, removes DC, decimates by 1, 2 or 4 and hands one 16-lane beat per decimated sample to the core through an asynchronous FIFO. Everything up to the FIFO write runs on ``adc_clk``. Only the FIFO read port and the overflow event live on ``core_clk``. The arithmetic is the one in :doc:`../datapath`, bit for bit.

Ports
-----

Both resets are the synchronized resets of their own domain.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Clock
     - Type or width
     - Meaning
   * - ``adc_clk``, ``adc_rst_n``
     - in
     - 
     - 1
     - ADC clock and its reset
   * - ``adc_lane_i``, ``adc_lane_q``
     - in
     - ADC
     - 16 x 14
     - pin samples, lane *r* at [14 *r* + 13 : 14 *r*]
   * - ``tmg_adc_window``
     - in
     - ADC
     - 1
     - the pin sample of this cycle belongs to the chirp
   * - ``tmg_adc_cfg``
     - in
     - ADC
     - ``ctg_adc_cfg_t``
     - adopted DC settings
   * - ``tmg_adc_decim``
     - in
     - ADC
     - ``ctg_decim_e``
     - adopted decimation
   * - ``tmg_adc_skip``
     - in
     - ADC
     - 1
     - the chirp's descriptor was not written, held from its ramp start to the next
   * - ``tmg_adc_abort``
     - in
     - ADC
     - 1
     - pulse, the engine is stopped by an abort from the next cycle
   * - ``core_clk``, ``core_rst_n``
     - in
     - 
     - 1
     - core clock and its reset
   * - ``adc_ifm_valid``, ``adc_ifm_ready``
     - out, in
     - core
     - 1
     - beat handshake
   * - ``adc_ifm_beat``
     - out
     - core
     - ``ctg_beat_t``
     - one decimated sample of every lane, with first and last flags
   * - ``adc_seq_overflow``
     - out
     - core
     - 1
     - FIFO_OVERFLOW event, one-cycle pulse

DC removal
----------

The pins enter an input register together with ``tmg_adc_window``, DC_MODE, DC_SHIFT and the lane's offsets of the same cycle, and we correct them from that register and register the result. The timing engine may adopt new settings in the cycle right after a window closes, so the settings must travel with their samples. A correction that read the port one cycle later could use the next frame's settings for the last sample. Each lane registers its own copy of the window, DC_MODE and DC_SHIFT, so no input bit drives the enables and shifters of all 32 channels. In the RTL a bit of DC_MODE or DC_SHIFT loads its 16 lane copies, and ``tmg_adc_window`` loads its 16 lane copies and the framing's copy, 17 flops. ``make loads LOADS_UNIT=ctg_adc`` counts 16 direct loads for the window, as for the settings, on commit dea53a8, because synthesis merges the framing's copy with the window copy of one lane (lane 15 in that run), which has the same input and reset. ``tmg_adc_decim`` is registered beside the framing's window copy. At 50 MHz the subtract, shift and saturate fit comfortably behind the register.

The estimate accumulator A (34 bits per lane and component) is updated only in window cycles while DC_MODE is 2, and is cleared by ``adc_rst_n`` alone. DC_MODE 3 is reserved and behaves as 0.

Decimation
----------

Each halfband stage keeps the odd-indexed samples of the chirp in a 16-entry line and the even ones in an 8-entry line. Because the odd taps other than the centre are zero, an output needs the eight symmetric pairs of the odd line and one even sample (u\ :sub:`2m-14`) for the centre tap, which is one half. The first sample of a chirp loads the even line and clears everything else, which gives u\ :sub:`j` = 0 for j < 0.

Both stages share one filter per lane and component. The coefficients are constants, so the filter has no multipliers. Each product is the pre-added pair shifted and added or subtracted once for every non-zero canonical signed digit of h\ :sub:`2p`, which makes 40 terms over the eight pairs and at most six for one pair. ``scripts/gen_halfband.py`` writes the digits into ``ctg_halfband_pkg`` next to the coefficients, and the filter stops elaboration when the digits of a pair do not add up to its coefficient.

An output is due after every odd input, which is every other ADC cycle for stage 1 and every fourth for stage 2, so one filter serves both and is idle a quarter of the time at D = 4. A stage requests a read of its lines in the cycle after its odd input. Stage 1 always wins and never requests in two consecutive cycles. The stage 2 lines hold still for two cycles, so a stage 2 request that loses waits exactly one cycle.

.. list-table::
   :header-rows: 1

   * - Register
     - Contents
   * - p1
     - the eight pre-added pairs (17 bits), the centre sample plus one, the stage and the chirp flags
   * - p2
     - two 34-bit partial sums, pairs 0 to 3 with the centre term (u\ :sub:`2m-14` + 1) 2\ :sup:`16`, and pairs 4 to 7
   * - p3
     - the total shifted right by 17 and saturated to 16 bits

The centre term carries the rounding half, so the last register only shifts and saturates. Sums are taken modulo 2\ :sup:`34` and the exact total fits in 34 bits, so a partial sum may wrap without changing the result. A result of stage 1 whose chirp runs at D = 4 becomes an input sample of stage 2.

D = 1 bypasses the filter, D = 2 takes the results of stage 1, and D = 4 those of stage 2. The direct path and the filter output meet in one beat register.

Chirp framing
-------------

The first flag marks the first window cycle. The last flag marks the window cycle followed by a low window, which is known one cycle later, so it is formed as the sample leaves the first register. A stage carries first to the output of its first odd input and last to the output of its last input.

A window of N D cycles gives exactly N beats. A window cut short (ABORT) can have odd length at a stage input. The stage then appends one zero sample in the next odd slot, so the chirp still closes with a last beat and has ceil(L / D) beats for a window of L cycles. None of these beats is written into the FIFO (see Crossing and events), so the cut chirp only keeps the filters' framing intact.

Latency
-------

Latency is counted in the RTL from the ``adc_clk`` edge that samples the pins into the input register to the FIFO write. It was not measured in a testbench.

.. list-table::
   :header-rows: 1

   * - D
     - ADC cycles to the FIFO write
   * - 1
     - 3
   * - 2
     - 7
   * - 4
     - 11, or 12 when the stage 2 read waits for stage 1

A window cut short adds the zero sample of each stage, at most three more cycles. Windows are at least 16 idle cycles apart (IDLE >= 16 and the window ends before the chirp does), so a chirp at D = 1 after one at D = 4 still leaves the beat register after it. The checker asserts that the direct path and the filter never deliver in the same cycle.

Crossing and events
-------------------

The FIFO is ``ctg_fifo_async`` with 16 entries of ``ctg_beat_t``. At D = 1 a beat is written every ADC cycle, and a slot is seen free on the write side about four ADC cycles after it was written, so five entries are in use even with a reader that never waits. The other eleven cover about 80 core cycles in which ctg_ifm holds its input, which is more than its wait at a chirp boundary.

The 514-bit output register of the FIFO loads only while it is empty, in groups of at most 32 bits. Each group has its own flop copies of the read availability, the output valid and the one-hot read slot, and forms its load enable from them alone. ``adc_ifm_ready`` therefore reaches only the output valid flag and its copies, one per group, and no load enable, pointer or slot copy of the read side. The cost is a read rate of one beat every two core cycles. At D = 1 a beat is written once in about 7.7 core cycles, so the FIFO still drains after a hold of ctg_ifm at about one beat every 2.7 core cycles. The checker asserts that the register never loads while it holds a beat and that no two beats are taken in consecutive cycles.

ctg_ifm holds its input only at a chirp boundary, and only when the next chirp arrives before the previous one has drained from its line, unless the core behind it is stalled. When the FIFO does refuse a beat, the beat is lost and FIFO_OVERFLOW is raised once for that chirp, on the first refused beat. One event per chirp keeps the events far enough apart for ``ctg_sync_toggle``, which cannot carry one event per ADC cycle.

Every chirp crosses as exactly one group from a first to a last beat, so ctg_ifm keeps its descriptors paired:

* A chirp whose descriptor was not written (``tmg_adc_skip``, taken in the cycle after the first window cycle) writes nothing, neither beats nor a marker. It raises no overflow either, because the timing engine reports it.
* A chirp that loses a middle beat writes nothing more and is owed one zero closing beat.
* A chirp whose first beat is lost is owed a one-beat marker (first and last, zero data).
* Owed beats go ahead of new beats as soon as a slot is free.

The count of chirps owed a marker cannot wrap. Such a chirp has had its descriptor written and not yet opened in ctg_ifm, because ctg_ifm opens a chirp only with its first beat or its marker, and a skipped chirp owes nothing. A written descriptor that no chirp has opened with sits in one of the four FIFO entries, in the FIFO's output register or in ctg_ifm's input register, so at most six chirps are owed a marker, and the count is three bits wide. The checker asserts the bound of six.

Resets follow the FIFO's rules:

* ``adc_rst_n`` clears the whole ADC side including the DC estimate. The FIFO is flushed, so the core holds at most a partial chirp without a last beat, which ctg_ifm discards on ``seq_fe_flush``.
* ``core_rst_n`` is seen on the ADC side through a two-flop synchronizer. From then on the rest of the interrupted chirp is not written, owed closing beats and markers are forgotten, and writing resumes with the next first beat. The reopened FIFO therefore starts on a chirp boundary, and the tail of the interrupted chirp raises no overflow event.

An abort empties the crossing of the aborted run. From the cycle after ``tmg_adc_abort`` the owed closing beat and markers are forgotten, and a cut flag stops every write until a window opens again. Beats of a chirp whose window opened before the stop, including those still in the filters, are therefore never written, and they raise no overflow event. The cut flag clears on an opening of the framing's window copy, which shows the opening one cycle late. ``tmg_adc_abort`` is registered beside that copy, and an opening registered together with the abort does not clear the flag, because that window opened in the abort cycle itself and belongs to the cut chirp. The next window opens only after the core has finished the abort and RUN has crossed again, which is far longer than the 19 cycles the input register and the filters take to empty at D = 4, so no beat of the cut chirp is left when the cut flag clears. ctg_seq ends the abort only when both FIFOs are empty, so the next run's first descriptor meets only its own beats.

Reduced size
------------

The parameter LANES of ``ctg_adc`` (16 by default, which the builds use) builds only the first LANES lanes, so that a synthesis or layout run of the unit alone stays small. Every submodule is kept. The DC removal, both halfband stages, the filter and the FIFO carry only the lanes built, and the other lanes of ``adc_ifm_beat`` read zero.

Checker
-------

``ctg_adc_checker`` is bound to the unit and asserts:

* at most one decimation path delivers per cycle;
* a stage 1 read is granted in the cycle of its request, and a stage 2 read by the second cycle;
* a first beat opens a chirp and every other beat falls inside one;
* no beat of a skipped chirp is offered to the crossing;
* at most six chirps are owed a marker, and the count never wraps;
* an abort leaves no closing beat or marker owed, and nothing is written or lost from the stop until a window opens again;
* each chirp closes after ceil(L / D) beats for its window of L cycles;
* overflow events are at least two ADC cycles apart;
* the framing copy and every lane's copy of the window, DC_MODE and DC_SHIFT hold the port value of the cycle before.

The FIFO carries its own checker from the common library.
