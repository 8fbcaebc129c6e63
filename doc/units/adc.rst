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

We correct the pins in their own cycle, together with ``tmg_adc_window`` and ``tmg_adc_cfg`` of that cycle, and register the result. The timing engine may adopt new settings in the cycle right after a window closes, so a correction one cycle later could use the next frame's settings for the last sample. At 50 MHz the subtract, shift and saturate fit comfortably behind the pins.

The estimate accumulator A (34 bits per lane and component) is updated only in window cycles while DC_MODE is 2, and is cleared by ``adc_rst_n`` alone. DC_MODE 3 is reserved and behaves as 0.

Decimation
----------

Each halfband stage keeps the odd-indexed samples of the chirp in a 16-entry line and the even ones in an 8-entry line. Because the odd taps other than the centre are zero, an output needs the eight symmetric pairs of the odd line and one even sample (u\ :sub:`2m-14`) for the centre tap, which is one half. The first sample of a chirp loads the even line and clears everything else, which gives u\ :sub:`j` = 0 for j < 0.

The multipliers are shared in time. An output is due after every odd input, and the odd line holds still until the next odd input, so the eight pairs are spread over the phases in between:

.. list-table::
   :header-rows: 1

   * - Stage
     - Input spacing
     - Phases
     - Multipliers per lane and component
   * - 1
     - 1 ADC cycle
     - 2
     - 4
   * - 2
     - 2 ADC cycles
     - 4
     - 2

That makes 192 multipliers of 17 x 18 bits for the 32 lane components. The stage pipeline is pre-add, multiply, pair sums, accumulate over the phases, then round and saturate, one register each. The centre term and the rounding half enter as (u\ :sub:`2m-14` + 1) 2\ :sup:`16` through the first product, so the final stage only shifts by 17 and saturates. Every partial sum fits in 34 bits.

D = 1 bypasses both stages, D = 2 uses stage 1, and D = 4 feeds stage 1 into stage 2. The three paths meet in one beat register.

Chirp framing
-------------

The first flag marks the first window cycle. The last flag marks the window cycle followed by a low window, which is known one cycle later, so it is formed as the sample leaves the first register. A stage carries first to the output of its first odd input and last to the output of its last input.

A window of N D cycles gives exactly N beats. A window cut short (ABORT) can have odd length at a stage input. The stage then appends one zero sample in the next odd slot, so the chirp still closes with a last beat and has ceil(L / D) beats for a window of L cycles. ctg_rfft sees the wrong length and ctg_ifm drops such chirps during the abort flush anyway.

Latency
-------

Latency is counted from the ``adc_clk`` edge that samples the pins to the FIFO write, and was measured in the unit testbench up to the beat at ``adc_ifm_valid`` with the core reading at once.

.. list-table::
   :header-rows: 1

   * - D
     - ADC cycles to the FIFO write
     - to ``adc_ifm_valid``
   * - 1
     - 2
     - 51 ns
   * - 2
     - 9
     - 191 ns
   * - 4
     - 18
     - 372 ns

The D = 4 path is 16 cycles longer than the direct path. Windows are at least 16 idle cycles apart (IDLE >= 16 and the window ends before the chirp does), so a chirp at D = 1 after one at D = 4 still leaves the beat register after it, with one cycle to spare. The checker asserts that two paths never deliver in the same cycle.

Crossing and events
-------------------

The FIFO is ``ctg_fifo_async`` with 16 entries of ``ctg_beat_t``. At D = 1 a beat is written every ADC cycle, and a slot is seen free on the write side about four ADC cycles after it was written, so five entries are in use even with a reader that never waits. The other eleven cover about 80 core cycles in which ctg_ifm holds its input, which is more than its wait at a chirp boundary.

ctg_ifm holds its input only at a chirp boundary, and only when the next chirp arrives before the previous one has drained from its line. When the FIFO does refuse a beat, the beat is lost and FIFO_OVERFLOW is raised once for that chirp, on the first refused beat. One event per chirp keeps the events far enough apart for ``ctg_sync_toggle``, which cannot carry one event per ADC cycle.

Resets follow the FIFO's rules:

* ``adc_rst_n`` clears the whole ADC side including the DC estimate. The FIFO is flushed, so the core holds at most a partial chirp without a last beat, which ctg_ifm discards on ``seq_fe_flush``.
* ``core_rst_n`` is seen on the ADC side through a two-flop synchronizer. From then on the rest of the interrupted chirp is not written, and writing resumes with the next first beat. The reopened FIFO therefore starts on a chirp boundary, and the tail of the interrupted chirp raises no overflow event.

Checker
-------

``ctg_adc_checker`` is bound to the unit and asserts:

* at most one decimation path delivers per cycle;
* a first beat opens a chirp and every other beat falls inside one;
* each chirp closes after ceil(L / D) beats for its window of L cycles;
* overflow events are at least two ADC cycles apart.

The FIFO carries its own checker from the common library.
