ctg_tmg
=======

ctg_tmg is the chirp and frame timing engine. It runs on ``adc_clk`` and drives the MMIC lines, the cascade sync and the ADC window, and it writes one descriptor per chirp into the descriptor FIFO whose read side is ``tmg_ifm_desc``. It also holds the ADC-domain configuration receiver and every crossing between the engine and ctg_seq.

The unit is split into five modules and one FIFO:

.. list-table::
   :header-rows: 1

   * - Module
     - Clock
     - Job
   * - ``ctg_tmg``
     - both
     - unit top, descriptor FIFO (``ctg_fifo_async``, four entries), RUN clear toggle
   * - ``ctg_tmg_receiver``
     - ADC
     - synchronizes the run level, the RUN clear toggle, both command toggles and the core reset, and holds the pending copy of the bank
   * - ``ctg_tmg_plan``
     - ADC
     - look-ahead register with the next chirp (slot, loop, profile values, dither, window end)
   * - ``ctg_tmg_dither``
     - none
     - sixteen LFSR steps, unrolled
   * - ``ctg_tmg_sequencer``
     - ADC
     - state machine, counters, registered MMIC outputs, descriptor write, adoption and event pulses
   * - ``ctg_tmg_report``
     - both
     - toggle synchronizers for the event pulses, core-side sampling of the frame report, level synchronizers

``ctg_tmg_pkg`` holds the local types (the working copy, the chirp record, the state enum). ``rtl/tmg/ctg_tmg.f`` lists the files in compile order.

Ports
-----

``adc_rst_n`` and ``core_rst_n`` are the domain resets after their reset synchronizers, so they assert asynchronously and release on their own clock.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Clock
     - Meaning
   * - ``adc_clk``, ``adc_rst_n``
     - in
     - 1
     - ADC
     - clock and reset
   * - ``time_ns``
     - in
     - 64
     - ADC
     - gPTP time bus
   * - ``sync_in``
     - in
     - 1
     - ADC
     - cascade sync from a master
   * - ``sync_out``
     - out
     - 1
     - ADC
     - high in each frame start cycle when SYNC_OUT_EN is set
   * - ``mmic_ramp_start``
     - out
     - 1
     - ADC
     - high in the ramp start cycle of every chirp
   * - ``mmic_tx_enable``
     - out
     - 12
     - ADC
     - enables of the current slot
   * - ``mmic_tx_phase``
     - out
     - 12 x 6
     - ADC
     - phase codes of the current slot
   * - ``mmic_adc_window``
     - out
     - 1
     - ADC
     - ADC window
   * - ``tmg_adc_window``
     - out
     - 1
     - ADC
     - same flop as ``mmic_adc_window``
   * - ``tmg_adc_chirp_start``
     - out
     - 1
     - ADC
     - high in the first window cycle of every chirp
   * - ``tmg_adc_skip``
     - out
     - 1
     - ADC
     - the chirp whose ramp started last is skipped, held from the cycle after its ramp start to the next ramp start
   * - ``tmg_adc_abort``
     - out
     - 1, pulse
     - ADC
     - the engine sees an abort and is stopped from the next cycle
   * - ``tmg_adc_cfg``
     - out
     - ``ctg_adc_cfg_t``
     - ADC
     - ADC part of the adopted generation
   * - ``tmg_adc_decim``
     - out
     - ``ctg_decim_e``
     - ADC
     - decimation of the adopted generation
   * - ``core_clk``, ``core_rst_n``
     - in
     - 1
     - core
     - clock and reset
   * - ``seq_tmg_bank``
     - in
     - ``ctg_bank_t``
     - core, held
     - bank of the commit in progress
   * - ``seq_tmg_apply_toggle``
     - in
     - 1
     - core
     - toggles once per commit
   * - ``seq_tmg_run``
     - in
     - 1
     - core
     - CTRL.RUN
   * - ``seq_tmg_abort_toggle``
     - in
     - 1
     - core
     - toggles once per abort
   * - ``tmg_seq_adopt``
     - out
     - 1, pulse
     - core
     - the engine adopted a generation, given by ``tmg_seq_engine_gen`` in the same cycle, and the core has read every descriptor written before the adoption
   * - ``tmg_seq_abort_done``
     - out
     - 1, pulse
     - core
     - the engine has stopped after an abort, and no adoption report is held back
   * - ``tmg_seq_event``
     - out
     - ``ctg_adc_events_t``, pulses
     - core
     - frame_start, frame_overrun, frame_aborted, sync_timeout, fifo_overflow, chirp_skipped
   * - ``tmg_seq_frame``, ``tmg_seq_frame_gen``, ``tmg_seq_frame_time``
     - out
     - 32, 8, 64
     - core
     - number, generation and timestamp of the frame, valid in the cycle of frame_start and held until the next one
   * - ``tmg_seq_frame_skipped``
     - out
     - 1
     - core
     - the frame is skipped whole, valid and held as ``tmg_seq_frame``
   * - ``tmg_seq_running``
     - out
     - 1
     - core
     - the engine runs a frame or waits for its next start
   * - ``tmg_seq_configured``
     - out
     - 1
     - core
     - the engine holds an adopted generation
   * - ``tmg_seq_engine_gen``
     - out
     - 8
     - core
     - generation the engine last adopted, 0 while it holds none
   * - ``tmg_ifm_desc_valid``, ``tmg_ifm_desc_ready``
     - out, in
     - 1
     - core
     - descriptor handshake
   * - ``tmg_ifm_desc``
     - out
     - ``ctg_desc_t``
     - core
     - chirp descriptor

Schedule
--------

The sequencer has five states: STOPPED, WAIT_SYNC (a slave waiting), WAIT_PERIOD (a master between frames), CHIRP_IDLE and CHIRP_RAMP. A chirp loads its record from the plan at its start cycle T\ :sub:`c`. CHIRP_IDLE counts down the cycles left to the ramp start (IDLE + d at T\ :sub:`c`), and CHIRP_RAMP counts up from 0 at R\ :sub:`c`. The transmitters are on while the idle count is at most TX_LEAD and through the whole ramp. The window is on while the ramp count is in [ADC_START, ADC_START + N D).

Every MMIC output is a flop whose input is decoded from the next state, so an output lands in exactly the cycle its state holds and no output is combinational. The same holds for ``tmg_adc_window`` and ``tmg_adc_chirp_start``.

The plan register always holds the chirp that starts next. Inside a frame that is the next slot (or slot 0 of the next loop) with the frame's dither. Otherwise it is chirp 0 of the next frame, with the dither drawn from the next frame number, built from the pending copy when that copy is usable. The plan is registered, so the chirp start only muxes registered values. The LFSR, the profile selection and the adders sit one cycle ahead.

Frame starts follow the interface specification:

* A master starts its first frame in the cycle after it sees RUN with a configuration held, and each next one at F + FRAME_PERIOD. A down-counter loaded with FRAME_PERIOD at F gives the distance to the programmed start and sticks at zero. At the last chirp's last cycle a count of 1 starts the next frame at once on time, a count of 0 starts it at once with FRAME_OVERRUN, and a larger count goes to WAIT_PERIOD.
* A slave takes a rising edge of ``sync_in`` (low in s - 1, high in s), found in cycle s + 1, and starts in s + 2. It takes the edge while it waits and also in its last chirp's last cycle. A master that starts a frame right at its own last chirp's end raises ``sync_out`` two cycles before the slave's last chirp ends, so the slave must take that edge to keep up. A slave never flags FRAME_OVERRUN.
* With RUN low at a frame end, or in WAIT_PERIOD or WAIT_SYNC, the engine stops. FRAME_LIMIT counts the frames of a run and stops the engine at the end of the last one. The count restarts at every rising edge of the RUN level that the receiver passes on and at every adoption while RUN is set, including an adoption at a frame start, whose frame is then the first of the new run. After a limit stop the engine stays stopped until it sees RUN low or adopts a new generation, and with RUN still set an adoption starts a new run at once.

A frame takes its number at its first ramp start R\ :sub:`0`, where the frame counter increments and frame_start is reported. A frame stopped between F and R\ :sub:`0` reports nothing, and its number and dither go to the next frame. Only an ADC-domain reset clears the frame counter.

Descriptors and reports
-----------------------

The descriptor is written into the FIFO in the ramp start cycle R\ :sub:`c`, and its timestamp field is ``time_ns`` itself, so the FIFO captures the bus value of that cycle. The sequencer writes only when the FIFO shows room, so the FIFO never overflows. A chirp whose descriptor is not written is skipped, following the interface specification (Crossing backlog):

* At the first ramp start of a frame, the frame is skipped whole when the FIFO is full or a close is owed. The frame report carries the skipped flag, and the core records the frame as dropped.
* At a later ramp start, a full FIFO refuses the descriptor. The sequencer copies the refused descriptor, with ``last_of_frame`` and ``close`` set, into a close register and owes it. The rest of the frame is skipped.
* The close register is written into the FIFO in any cycle with room, and no chirp descriptor is written while a close is owed. A frame crosses only while no close is owed, so one register is enough.
* ABORT and a core reset seen in the ADC domain drop an owed close, because the core ends the frame that owed it as aborted or forgets it.

The core counts a chirp against the bank of its generation from the cycle its descriptor leaves the FIFO, so a descriptor still in the FIFO is invisible to the commit. The adopt pulse is therefore held back until the core has read every descriptor written before the adoption:

* The core side counts the descriptors it reads and sends the count in gray code through two flops. The sequencer counts the descriptors it writes. Both counts are five bits wide, and at most six descriptors are ever unread, so the difference never wraps.
* At an adoption the sequencer stores its write count, including a descriptor written in the same cycle, as the mark. A close owed at that point belongs to the older generation and raises the mark by one when it is written. If it is dropped instead, the mark stays.
* The adopt pulse is raised once the read count has reached the mark and no such close is owed. With the FIFO empty, as in every case without a backlog, the pulse follows the adoption by one cycle.
* While the engine holds no configuration it writes nothing, and both resets that clear the configuration empty the FIFO, so the write count follows the read count.

A held report delays GENERATION.ENGINE, STATUS.CONFIGURED after a reset, and the completion of the commit. It never delays the adoption itself or the frames of the new generation.

``tmg_adc_skip`` is a flop loaded at every ramp start. ctg_adc takes it at the first window cycle of the chirp, and writes no beat of a skipped chirp. fifo_overflow is raised at the first skipped chirp of a frame and chirp_skipped at every skipped chirp, both from the ramp start cycle. Ramp starts are at least 128 cycles apart, so both pulses are far enough apart for the toggle crossing.

The FIFO holds four descriptors. Its output register loads only while it is empty, so ``tmg_ifm_desc_ready`` reaches only the output valid flag and its copies, and ctg_ifm can take at most one descriptor every two core cycles, far more than one per chirp. The first beat of a chirp reaches ctg_ifm at most a few cycles after its ramp start plus ADC_START, and ctg_ifm takes a descriptor as soon as the previous one has left its input register, so a full FIFO means that the core has fallen four chirps behind or is in reset.

The frame report registers (number, generation, ``time_ns`` of R\ :sub:`0` and the skipped flag) load at the edge after R\ :sub:`0`, and the frame_start pulse follows one ADC cycle later. The core samples the registers when the pulse arrives. frame_overrun is raised with frame_start of the delayed frame. frame_aborted is raised two cycles after the abort is seen, and abort_done one cycle after that, so the core always receives frame_start, frame_aborted and abort_done of one frame in that order. An adoption report still held back at that point delays abort_done until it has gone out, because ctg_seq renumbers its generations from ``tmg_seq_engine_gen`` when the abort ends. The FIFO is emptied by the flush during the abort, so the wait is short.

SYNC_TIMEOUT counts from 0 in the first waiting cycle w, and the events fall in cycles w + T, w + 2T and so on. The count also restarts when a waiting slave adopts a generation. A SYNC_TIMEOUT of 1 is taken as 2 to keep the events two cycles apart for the toggle crossing.

Configuration receiver
----------------------

The receiver copies the ADC part of ``seq_tmg_bank`` (``tmg``, ``adc`` and ``fe.generation``) in the cycle after it sees the synchronized apply toggle change. The copy is usable only after three further cycles with no core reset seen. A core reset seen at any time drops it, and so does an abort. An apply and an abort seen in the same cycle count as apply then abort, so the copy is dropped.

Adoption happens in one of two ways:

* An idle engine (STOPPED or WAIT_SYNC) adopts a usable copy at once.
* A frame start adopts the copy when the plan of its chirp 0 was built from it. The copy must therefore be usable in cycle F - 2. A copy that becomes usable later is adopted at the next boundary, which the specification allows for a commit that meets a frame boundary.

A frame start and an idle adoption never happen in the same cycle. The start wins and the copy waits for the next boundary.

A low of RUN shorter than an ADC period can fall between two samples of the level. ``ctg_tmg`` therefore flips a core-domain toggle at every fall of ``seq_tmg_run``, and the receiver crosses it with the level. A change of that toggle shows the sequencer RUN low for that one cycle, so every clear is seen and a RUN cleared and set again however quickly starts a new run. When the level low was sampled too, the toggle change falls inside that low or lengthens it by one cycle.

The toggle edge detectors keep their previous values in step with the synchronized toggles while the ADC domain alone is in reset, so a toggle level left from before that reset is never taken as a request. While a core reset is seen they are held at zero, because the core reset returns the toggles to zero. The synchronizers themselves are cleared only while both resets are asserted.

Crossings
---------

Latencies are counted from the source edge that changes the signal. Each synchronizer can add one more destination cycle.

.. list-table::
   :header-rows: 1

   * - Crossing
     - Path
     - Latency
   * - ``seq_tmg_apply_toggle`` to copy taken
     - 2 flops, edge detect
     - 3 ADC edges, usable 3 cycles later
   * - APPLY to ``tmg_seq_adopt``, idle engine
     - copy, hold, adopt, toggle back
     - 8 ADC edges and 4 core edges
   * - ``seq_tmg_abort_toggle`` to MMIC outputs inactive
     - 2 flops, edge detect
     - 3 ADC edges
   * - ``seq_tmg_abort_toggle`` to ``tmg_seq_abort_done``
     - as above, 3 stages, toggle back
     - 6 ADC edges and 4 core edges
   * - ``seq_tmg_run`` rising to first frame start of a master
     - 2 flops
     - F at the 3rd ADC edge
   * - ``seq_tmg_run`` falling and rising between two ADC samples, to the first frame start of the new run
     - fall toggle (1 core flop), 2 flops, edge detect
     - 1 core edge, then F at the 4th ADC edge
   * - ``core_rst_n`` falling to MMIC outputs inactive
     - 2 flops, synchronous stop
     - 3 ADC edges
   * - ADC event to ``tmg_seq_event`` or ``tmg_seq_adopt``
     - toggle synchronizer, alignment flop
     - 1 ADC edge and 4 core edges
   * - ``mmic_ramp_start`` to ``tmg_ifm_desc_valid``
     - ``ctg_fifo_async``
     - 1 ADC edge and 4 core edges
   * - running and configured levels
     - ADC flop (``running_q``, ``configured_q``), 2 flops
     - 2 core edges
   * - descriptor read to the sequencer's read count
     - gray count, 2 flops
     - 1 core edge and 3 ADC edges

``tmg_seq_adopt`` and the frame_start pulse come with multi-bit values that are sampled without a synchronizer. They load at least one ADC cycle before the pulse toggles and hold until the next pulse, so the SDC needs a maximum delay of at most one core period on the paths from ``u_sequencer`` report and working registers to ``u_report``. The bank copy in the receiver is the same kind of path (``seq_tmg_bank`` is held while a commit is pending) and needs the same constraint.

Resets and abort
----------------

* ``adc_rst_n`` resets every engine flop asynchronously, so the MMIC outputs go inactive at the assertion. After the release the engine is stopped without a configuration and the frame counter is 0.
* A core reset seen in the ADC domain stops the engine at the next edge with the outputs inactive, drops the configuration and the pending copy, and raises no event. The frame counter and dither are kept.
* An abort stops the engine at the next edge, drops the pending copy and an owed close, and pulses ``tmg_adc_abort`` so that ctg_adc forgets its owed beats and cuts the open chirp. The generation is kept. The run level is ignored for three cycles after the abort, because ctg_seq clears RUN with the abort but the two cross separately. From the stop nothing is written into the FIFO until the first ramp start of a new run.

``tmg_seq_configured`` is set by the adopt pulse and gated by the synchronized configured level, so an adopt pulse that arrives after an ADC-domain reset never shows the engine as configured.

Rules for ctg_seq
-----------------

The receiver relies on the following behaviour of ctg_seq:

* No toggle is sent while ctg_seq sees the ADC domain in reset. An APPLY written then waits for the release.
* No APPLY toggle is sent between an abort toggle and ``tmg_seq_abort_done``.
* ``seq_tmg_run`` falls no later than the abort toggle.
* ``seq_tmg_bank`` holds from the toggle until the adoption is reported or the commit is cancelled.
* Pulses that arrive while ctg_seq sees the ADC domain in reset are ignored. No ``tmg_seq_abort_done`` follows an abort that meets an ADC-domain reset.

Notes for ctg_adc
-----------------

``tmg_adc_cfg`` and ``tmg_adc_decim`` change only at an adoption, which is never inside a window, but they can change in the cycle right after a window ends. ctg_adc should latch them at ``tmg_adc_chirp_start`` and keep them to the end of that chirp's decimation. ``tmg_adc_chirp_start`` marks the cycle where the filter history is cleared.

Assertions
----------

``rtl/sva/ctg_tmg_checker.sv`` is bound to ``ctg_tmg``. It checks that the outputs are inactive during an ADC reset and after a core reset or abort is seen, that a ramp start is one cycle long and coincides with a descriptor write or a skip, that the FIFO is written only with room and no chirp descriptor is written while a close is owed, that the window lies in the ramp and lasts exactly N D cycles, that transmitter lines are active only inside a chirp, that ``sync_out`` only marks a frame start, that a generation is adopted only when usable, only while idle or at a frame start, and never changes inside a frame, that a frame's first chirp is planned from the pending copy exactly when that copy is adopted at the launch or in the cycle before, so a sync edge that meets an adoption cannot start a frame with two generations, that no APPLY arrives while a copy is pending, that the frame count of the run restarts at every RUN rising edge and every adoption while RUN is set, that it otherwise counts each frame start and moves in no other way than back to zero, that it never lets a frame start past FRAME_LIMIT, that every change of the run-clear toggle seen by the receiver shows the sequencer RUN low in that cycle, that the running level sent to the core equals the state decode (any state but STOPPED) in every cycle, reset included, that every event pulse source stays two cycles apart, that an abort leaves no close owed and no descriptor is written from the stop to the next ramp start, that the core sees an adopt pulse only when no descriptor of another generation waits in the FIFO, its read register or the close register, and the valid/ready rules of ``tmg_ifm_desc`` while the FIFO's read side is open.
