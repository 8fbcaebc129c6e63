Unit interfaces
===============

The units connect over valid/ready channels with packed-struct payloads from ``ctg_pkg``. A transfer happens in a cycle where valid and ready are both high. A sender keeps valid and the payload stable until the transfer. Names follow source_destination_meaning. Configuration reaches the core front-end units as both banks (``cfg_bank0``, ``cfg_bank1``, type ``ctg_fe_cfg_t``), and a unit uses bank ``desc.generation[0]`` for each chirp, chosen when it begins that chirp.

Front-end chain
---------------

.. list-table::
   :header-rows: 1

   * - Channel
     - Payload
     - From, to
     - Rule
   * - ``adc_ifm_beat``
     - ``ctg_beat_t``
     - ctg_adc, ctg_ifm
     - core clock, one beat per decimated sample, first and last flags per chirp. ctg_adc cannot be held, so a full crossing FIFO drops the beat and raises FIFO_OVERFLOW.
   * - ``tmg_ifm_desc``
     - ``ctg_desc_t``
     - ctg_tmg, ctg_ifm
     - core side of the descriptor FIFO. ctg_ifm takes a descriptor with the first beat of each chirp and waits for it if it is not there yet.
   * - ``ifm_rfft_beat``, ``ifm_rfft_chirp``
     - ``ctg_beat_t``, ``ctg_chirp_t``
     - ctg_ifm, ctg_rfft
     - the chirp status is sent once, after the chirp's last beat, because ifm_hit is final only then. ctg_rfft pairs statuses with chirps in order, so it learns N and the chirp's settings when the chirp is complete in its buffer.
   * - ``rfft_bfp_bin``, ``rfft_bfp_chirp``
     - ``ctg_bin_t``, ``ctg_chirp_t``
     - ctg_rfft, ctg_bfp
     - R bins per chirp in bin order, one status per chirp, sent before the chirp's first bin. Once a status is sent, all R bins of that chirp follow, also during a flush. ctg_bfp takes a status only after the previous chirp's last bin.
   * - ``bfp_out_record``, ``bfp_out_chirp``
     - ``ctg_record_t``, ``ctg_chirp_t``
     - ctg_bfp, ctg_out (head) or ctg_cube (full)
     - R / 2 records per chirp, pair index p from 0, one status per chirp before its first record.

Every chirp whose descriptor ctg_ifm has taken ends exactly once, and the unit where it ends reports it to ctg_seq with a one-cycle pulse and the chirp's status: ctg_out or ctg_cube when its last packet or write is accepted (``*_seq_chirp_done``, ``*_seq_chirp``), or ctg_ifm, ctg_rfft, ctg_cube or ctg_out when it discards a chirp on a flush or an abort (``*_seq_chirp_drop``, ``*_seq_chirp``). ctg_seq uses these to complete a commit and to build FRAME_STATUS.

Flush
-----

ctg_seq drives ``seq_fe_flush``, a core-domain level, while the ADC domain is seen in reset (``adc_rst_n`` through a two-flop synchronizer) and while an abort is in progress until the front end is empty. A unit that sees it drops its partial input chirp, reports the drop, and goes idle at the chirp boundary. While the flush is high and no chirp is open, ctg_ifm takes every descriptor it is offered and reports each as dropped, and discards every beat. A first beat inside an open chirp drops the open chirp, and a beat without the first flag outside a chirp takes that chirp's descriptor and drops it, so descriptors and chirps never fall out of step. During an abort ctg_seq also drives ``seq_fe_abort``, and ctg_out drops and reports every chirp that reaches it while the abort lasts. ctg_seq keeps the flush high for at least 256 core cycles after ``tmg_seq_abort_done``, which covers the ADC pipeline (18 ADC cycles at D = 4). During an abort the whole front end drops what it holds. During an ADC reset chirps already complete in ctg_rfft and beyond are still delivered. Each unit reports ``*_seq_idle``.

Timing engine and configuration crossing
----------------------------------------

ctg_tmg holds the ADC-domain configuration receiver. ctg_seq presents the bank of the commit in progress and a toggle.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir at ctg_tmg
     - Clock
     - Meaning
   * - ``seq_tmg_bank``
     - in
     - core, stable while pending
     - ``ctg_bank_t`` of the generation being committed
   * - ``seq_tmg_apply_toggle``
     - in
     - core
     - toggles once per commit
   * - ``seq_tmg_run``
     - in
     - core
     - CTRL.RUN
   * - ``seq_tmg_abort_toggle``
     - in
     - core
     - toggles once per abort
   * - ``tmg_seq_adopt``
     - out
     - core, pulse
     - the engine adopted the committed generation
   * - ``tmg_seq_abort_done``
     - out
     - core, pulse
     - the engine has stopped after an abort
   * - ``tmg_seq_event``
     - out
     - core, pulses
     - ``ctg_adc_events_t`` (frame_start, frame_overrun, frame_aborted, sync_timeout, fifo_overflow of the descriptor FIFO)
   * - ``tmg_seq_frame``, ``tmg_seq_frame_gen``, ``tmg_seq_frame_time``
     - out
     - core, valid with frame_start
     - number, generation and timestamp of the frame that started
   * - ``tmg_seq_running``, ``tmg_seq_configured``, ``tmg_seq_engine_gen``
     - out
     - core, levels
     - engine state as the core sees it
   * - ``tmg_adc_window``, ``tmg_adc_cfg``
     - out
     - ADC
     - ADC window of the current cycle and the adopted ``ctg_adc_cfg_t`` and decimation for ctg_adc
   * - ``tmg_ifm_desc``
     - out
     - core
     - descriptor channel

The ADC side copies ``seq_tmg_bank`` when the synchronized toggle changes, and holds the copy unusable for three further ADC cycles, discarding it if a core reset is seen in that time, so a bank cleared by a core reset is never adopted. Multi-bit values that cross with a pulse are held stable in the source domain from before the pulse until the next pulse.

ctg_seq
-------

ctg_seq takes the AXI4-Lite port, the register file and both banks, sends ``cfg_bank0`` and ``cfg_bank1`` to the front end, drives the indirect table port to ctg_ifm (table 1) and ctg_rfft (table 0) with ``*_busy`` levels back, collects event pulses (``rfft_seq_overrun``, ``adc_seq_overflow``, ``cube_seq_axi_error``), and in the full build gives each frame its cube buffer (``seq_cube_buffer``, ``seq_cube_drop``) and takes ``cube_seq_frame_done`` and ``cube_seq_write_idle`` per client.

A table owner raises its busy level at least one cycle before it starts to use the table, because the table request leaves ctg_seq from a flop.
