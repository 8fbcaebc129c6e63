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
     - core side of the descriptor FIFO. ctg_ifm takes a descriptor with the first beat of each chirp and waits for it if it is not there yet. A closing descriptor (see :doc:`interface`, Crossing backlog) is taken without a beat and becomes a chirp of one zero sample.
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

ctg_seq takes the AXI4-Lite port, the register file and both banks, sends ``cfg_bank0`` and ``cfg_bank1`` to the front end, drives the indirect table port to ctg_ifm (table 1) and ctg_rfft (table 0) with ``*_busy`` levels back, collects event pulses (``rfft_seq_overrun``, ``adc_seq_overflow``, ``cube_seq_axi_error``), and in the full build gives each frame its cube buffer (``seq_cube_buffer``, ``seq_cube_owner``, ``seq_cube_drop``) and takes ``cube_seq_frame_done`` and ``cube_seq_write_idle`` per client.

A table owner raises its busy level at least one cycle before it starts to use the table, because the table request leaves ctg_seq from a flop.

Back end
--------

ctg_seq starts each back-end frame and each phase, and the units tell it when they are done. Configuration reaches the back-end units as the ``ctg_be_cfg_t`` latched with the frame's cube buffer, held stable by ctg_seq from the start of DOPPLER until the frame leaves the back end, with the frame facts (``ctg_be_frame_t``).

.. list-table::
   :header-rows: 1

   * - Channel or signal
     - Payload
     - From, to
     - Rule
   * - ``seq_be_cfg``, ``seq_be_frame``
     - ``ctg_be_cfg_t``, ``ctg_be_frame_t``
     - ctg_seq, back-end units
     - stable while any phase of the frame runs, except ``seq_be_frame.bad``, a sticky level that rises in the cycle after an error of the frame is reported. ctg_out takes it for the header no earlier than two cycles after ``cube_seq_write_idle[2]`` rises behind the last record.
   * - ``seq_dfft_start``, ``seq_cfar_start``
     - pulse
     - ctg_seq, ctg_dfft and ctg_cfar
     - the same cycle, at the start of DOPPLER. ctg_cfar clears its list and counts.
   * - ``dfft_seq_done``, ``dfft_seq_idle``
     - pulse, level
     - ctg_dfft, ctg_seq
     - the last RD cell has been sent and every write-back record and exponent byte has been accepted by ctg_cube. ``dfft_seq_idle`` is high while the unit holds no frame work and nothing of it is in flight in the FFT core.
   * - ``cfar_seq_done``
     - pulse, with ``cfar_out_count`` and ``cfar_out_overwrites``
     - ctg_cfar, ctg_seq and ctg_out, and ``cfar_out_count`` also to ctg_aoa
     - the last cell of the map has been tested and the list is final. COUNT and the overwrite count are stable until the next ``seq_cfar_start``.
   * - ``seq_out_start``
     - pulse
     - ctg_seq, ctg_out
     - start of LIST, after DOPPLER (and AOA) ended
   * - ``out_seq_done``
     - pulse
     - ctg_out, ctg_seq
     - the header's write response has returned, which is the DETECTIONS event
   * - ``seq_be_abort``
     - level
     - ctg_seq, back-end units
     - CTRL.ABORT in progress. Units stop issuing requests, drop their work, keep taking read data and write responses, and raise ``*_seq_idle`` when nothing of theirs is in flight. A receiver keeps accepting what a sender presents while the abort lasts and discards it (ctg_cube read requests, write-back records and list writes, ctg_cfar cells), so a request, record or cell already presented when the abort begins is taken, as the valid/ready rule requires, and no valid is left waiting.
   * - ``dfft_cube_rd_req``
     - ``ctg_cube_rd_req_t``
     - ctg_dfft, ctg_cube
     - valid/ready. The requester has room for every beat before it asks, because read data cannot be held.
   * - ``cube_dfft_rd_beat``
     - ``ctg_cube_rd_beat_t``
     - ctg_cube, ctg_dfft
     - valid only. Beats return in request order, ``last`` on the last beat of each request, ``error`` on a SLVERR or DECERR beat, whose data is then zero.
   * - ``dfft_cube_wb``
     - ``ctg_cube_wb_t``
     - ctg_dfft, ctg_cube
     - valid/ready, one record and its exponent byte, written by ctg_cube as client 1 with the front-end bursts
   * - ``dfft_cfar_cell``
     - ``ctg_rd_cell_t``
     - ctg_dfft, ctg_cfar
     - valid/ready, the map in scan order. ctg_cfar takes one cell per cycle once its line buffers have room.
   * - ``out_cfar_rd_valid``, ``out_cfar_rd_index``, ``cfar_out_rd_entry``
     - ``LIST_INDEX_W`` bits, ``ctg_detection_t``
     - ctg_out, ctg_cfar
     - list read port. Position n (0 to COUNT - 1, oldest first) asked in cycle c (``out_cfar_rd_valid`` high) is answered in cycle c + 2 with ``cfar_out_rd_valid``. Reads are taken only between ``cfar_seq_done`` and the next ``seq_cfar_start``.
   * - ``cfar_seq_idle``, ``out_seq_idle``
     - level
     - ctg_cfar and ctg_out (list writer), ctg_seq
     - the unit holds no frame work: high before ``seq_cfar_start`` or ``seq_out_start`` and after its done pulse or an abort
   * - ``seq_aoa_start``, ``aoa_seq_done``, ``aoa_seq_idle``
     - pulse, pulse, level
     - ctg_seq, ctg_aoa
     - start of AOA after DOPPLER ended, and its end: every detection of the list has its angle fields. With AOA_CTRL.ENABLE clear ctg_aoa answers the start in the next cycle and its angle fields read zero.
   * - ``aoa_cfar_rd_valid``, ``aoa_cfar_rd_index``
     - ``LIST_INDEX_W`` bits
     - ctg_aoa, ctg_cfar
     - the list read port of ctg_cfar is shared: ctg_aoa reads it during AOA and ctg_out during LIST, which never overlap. The full top ORs the strobes, selects the index of the strobing unit, and sends ``cfar_out_rd_valid`` and ``cfar_out_rd_entry`` to both.
   * - ``aoa_cube_rd_req``, ``cube_aoa_rd_beat``
     - ``ctg_cube_rd_req_t``, ``ctg_cube_rd_beat_t``
     - ctg_aoa, ctg_cube
     - read client 3 (angle fetch), with the rules of the Doppler fetch. Read clients never run in the same phase.
   * - ``out_aoa_rd_valid``, ``out_aoa_rd_index``, ``aoa_out_rd_valid``, ``aoa_out_rd_angle``
     - ``LIST_INDEX_W`` bits, ``ctg_angle_t``
     - ctg_out, ctg_aoa
     - angle fields of list position n, asked in cycle c and answered in cycle c + 2, taken during LIST only
   * - ``seq_aoa_table_*``, ``aoa_seq_busy``
     - as for tables 0 and 1
     - ctg_seq, ctg_aoa (tables 4 to 7)
     - busy for the whole AOA phase
   * - ``out_cube_list_aw``, ``out_cube_list_w``
     - ``ctg_cube_list_aw_t``, ``ctg_cube_list_w_t``
     - ctg_out, ctg_cube
     - valid/ready each, written as client 2. ctg_cube forwards the bursts in order and counts them outstanding until their responses.
   * - ``cube_seq_write_idle[c]``
     - level per client
     - ctg_cube, ctg_seq and ctg_out
     - client c has nothing queued in ctg_cube and no burst issued without its response. It falls in the cycle after the client's handshake. Each client has at most 64 bursts accepted and not yet answered, and ctg_cube stops taking its requests at that count.
   * - ``cube_seq_axi_error``, ``cube_seq_axi_read_error``
     - pulse each, with client and response
     - ctg_cube, ctg_seq
     - a write response and a read beat with SLVERR or DECERR, reported on separate ports so both count in one cycle. A write error is reported no later than the cycle in which its client's ``cube_seq_write_idle`` rises, and ctg_seq sets ``seq_be_frame.bad`` in the next cycle.
   * - ``cube_seq_read_idle``
     - level
     - ctg_cube, ctg_seq
     - no read is outstanding
   * - ``seq_cube_owner``
     - ``ctg_cube_owner_t`` per buffer
     - ctg_seq, ctg_cube
     - number and generation of the frame that took the buffer, and whether it still writes it. ctg_cube writes a chirp only while the chirp's own frame writes its buffer, so nothing of a dropped frame is written in any order of arrival. Frame numbers restart after an ADC-domain reset, but the frames of the new run carry a newer generation.
   * - ``seq_cube_drop_gen``, ``seq_cube_committed``
     - ``GEN_W`` bits each
     - ctg_seq, ctg_cube
     - generation of the frame named by ``seq_cube_drop``, and GENERATION.COMMITTED. ``ctg_cube_checker`` keeps the last drops of each buffer until a newer generation is committed and checks that no record of them is written.
   * - ``ifm_seq_take``, ``ifm_seq_take_last``
     - pulse each, with ``ifm_seq_take_desc``
     - ctg_ifm, ctg_seq
     - a descriptor taken, and a chirp's last beat taken by ctg_ifm. ctg_seq stamps the last beat of a frame's last chirp for LATENCY_CYCLES.
   * - ``seq_dfft_table_*``, ``seq_cfar_table_*``, ``dfft_seq_busy``, ``cfar_seq_busy``
     - as for tables 0 and 1
     - ctg_seq, ctg_dfft (table 2) and ctg_cfar (table 3)
     - busy for the whole DOPPLER phase

A read request names a place in the cube and a number of 32-byte beats. In the mantissa plane the first beat is at MANT + ((p S + t) Nc + k) 64 + 32 ``half``. In the exponent plane it is the beat that holds byte EXP + (p S + t) Nc + k, that is the byte address rounded down to 32, so at Nc = 16 one beat holds the exponents of two segments and the requester picks its bytes. ctg_cube splits a request into bursts of at most eight beats that never cross 4 KB, and returns the beats in order.

The RD cells that ctg_cfar takes carry the row and bin, so the unit needs no count of its own to find row edges, but it takes R and Nc from ``seq_be_cfg``. An error beat or response never stops a phase: ctg_cube reports it to ctg_seq (``cube_seq_axi_error`` with the client), which marks the frame BAD.
