Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, working concrete cases through it step by step. A second review of the plan followed, and the back end and the angle estimation were reviewed when their specifications were written. Each finding below was shown with a failing case and fixed in the plan or the specification. The last column names the test or run that covers it, or says plainly that none does.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR1
     - high
     - M = 1 and one detection in bin pair 0, which the Doppler FFT handles last. Its in-place write-back is still in flight when AOA starts, and AXI does not order the read after the write, so the angle is computed from range-domain data.
     - DOPPLER ends only when ctg_cube reports every write-back response returned. ctg_cube counts outstanding write bursts per client (:doc:`backend`).
     - ``backend_dr1_last_write_back_stall`` and ``angle_dr1_fetch_after_write_back``
   * - DR2
     - high
     - A generation is taken at frame 0 and ``adc_rst_n`` pulses mid-frame. The back end never takes its copy, the snapshot stays frozen and the next APPLY waits for ever. ABORT and a slave without sync do the same.
     - Two banks, an idle engine adopts at once, ADC reset, core reset and ABORT cancel a pending commit, back-end part latched per cube buffer.
     - ``dr2_adc_reset_then_apply``, ``dr2_slave_timeout_then_master``, ``dr2_abort_then_apply``
   * - DR3
     - high
     - A commit is pending and ``core_rst_n`` asserts within two ADC cycles of a boundary. The snapshot clears while the request still reads 1, and the engine adopts a torn configuration.
     - The ADC domain sees the core reset through a synchronizer, stops, drops its configuration and any copy taken in the three cycles before, and waits for APPLY.
     - ``dr3_core_reset_before_boundary``
   * - DR4
     - high
     - A tone 6 dB below full scale at 1,024 points gives about 71 dB with one bit of scaling per stage, below the 72 dB target.
     - Data-dependent scaling chosen by a model sweep before the RTL (:doc:`fft`).
     - ``make target3`` on the range output with each bin's own exponent (minimum 81.9 dB over 1,200 tones) and ``make sweep`` on the model (minimum 81.3 dB over 4,200 tones), on commits 040747c and 720f706 and again on 8f6c0b4. Aligning the output to one block exponent had set a floor of 71.2 dB, so the range datapath now rounds each bin once from its own exponent (:doc:`fft`).
   * - DR5
     - high
     - N = R = 1,024, S = 1, Nc = 16, 16 vectors, 1,024 detections. A one-deep angle prefetch pays 150 ns per detection and misses the latency bound.
     - A fetch queue with up to 16 reads outstanding across detections.
     - ``angle_dr5_fetch_queue`` (165,011 cycles against a bound of 182,202, 90.6 %, on commit 04e819e)
   * - DR6
     - medium
     - S = 1, Nc = 256, R = 512. A corner-turn ring of one bin pair holds one segment and every pair waits for its fetch.
     - The ring is used whole as 3,072 / Nc segment slots with look-ahead across bin pairs.
     - ``backend_size_s1_nc256`` and the ``budget`` case of the ctg_dfft unit suite (DOPPLER in 1.0105 times its FFT cycles at S = 1, Nc = 256 and R = 64, commit 0c8b758). R = 512 was not run.
   * - DR7
     - high
     - Gr + Tr = 16 at default sizes. The next pair's FFT outputs land in the NCI rows while CFAR still drains them.
     - NCI rows are double-buffered.
     - ``backend_dr7_back_to_back_pairs``
   * - DR8
     - medium
     - Nc = 64, Hann Doppler window, a strong target. The Doppler peak clips in the record format and the angle moves.
     - A programmed Doppler-scale shift with saturation before recompression.
     - ``backend_dr8_strong_target_hann``
   * - DR9
     - medium
     - FRAME_OVERRUN in every frame. A sticky level crossing cannot be cleared from the core, and an edge-detected one counts once.
     - ADC-domain errors cross as events, and ctg_seq alone holds sticky bits and counts.
     - ``dr9_overrun_every_frame``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR1
     - high
     - The plan drew a new dither value for every chirp and added it to the idle time, so the errors accumulated over the frame. Mid-frame ramps sat about 20 us rms from even spacing, and a target at 29 m/s lost its Doppler peak. Tests passed because the model followed the same rule.
     - One dither value per frame, used in every idle time of that frame (:doc:`interface`, Dither). The scene generator takes the actual ramp start of every chirp for moving targets.
     - ``schedule_dither_profiles`` and ``make target1``
   * - SR2
     - high
     - ``core_rst_n`` alone cleared the run level and configuration receiver of the ADC domain asynchronously while the timing engine's other flops kept running, and ``adc_rst_n`` alone cleared the core side of the sample FIFO in mid-cycle while ctg_ifm sampled it. A torn state or a transmitter left on could follow.
     - Each domain sees the other's reset through a synchronizer, gates its side of every crossing, then clears it synchronously. A FIFO pointer is cleared only after the other side is gated. MMIC outputs are cleared by ``adc_rst_n`` itself.
     - ``reset_adc_alone_mid_frame``, ``reset_core_alone_mid_frame``, ``frontend_reset_adc_mid_chirp``, ``frontend_reset_core_in_fft`` and the ctg_fifo_async unit test (each side reset alone at random phases)
   * - SR3
     - high
     - A cascade slave waits for sync with generation 5. APPLY of 6 completes at once because no frame is in flight in the core, sync then starts a frame with 5, and a second APPLY overwrites the bank that frame is using.
     - A commit completes only when the engine has adopted the generation and every chirp of older generations has left the front end, counted per bank from the chirp start, delivery and drop reports.
     - ``commit_waits_for_adoption``
   * - SR4
     - high
     - The list header could leave before the last record's write response, so a record SLVERR arriving later was missing from a header marked good.
     - The header waits until the list client has no record write outstanding (:doc:`backend`).
     - ``backend_list_record_slverr``
   * - SR5
     - medium
     - The 3 x 3 local maximum had no rule for equal cells. Two saturated cells across the Doppler wrap either both vanish or are both reported.
     - Strictly greater than earlier neighbours in scan order, greater or equal to later ones (:doc:`backend`).
     - ``backend_doppler_wrap_and_edges`` and the ctg_cfar unit suite

Back-end review
---------------

The specification of the back end (registers, list format, arithmetic and unit channels) was reviewed in the same way once it was written, while its units were being designed. The findings were fixed in the specification and the units followed it.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - BR1
     - high
     - The write-idle level of the write-back and list clients counted only bursts issued on AXI. With ``m_axi_awready`` low after the second-to-last write-back burst, DOPPLER could end with the last record still queued in ctg_cube, which is DR1 again.
     - A client is idle only with nothing queued and nothing issued without its response, and the level falls in the cycle after the client's handshake (:doc:`units`).
     - ``review_br1_last_write_back_queued``
   * - BR2
     - high
     - ctg_out had no way to see an error of the last record before it built the header, because the frame facts were fixed for the whole phase.
     - ``seq_be_frame.bad`` is a sticky level set in the cycle after an error report, and the list writer takes it no earlier than two cycles after the list client goes idle.
     - ``review_br2_list_queued_last_record_slverr``, ``backend_list_record_slverr``
   * - BR3
     - high
     - Clearing CUBE_HOLD or writing CUBE_RELEASE could free a buffer that the back end was still reading, and a later frame could write into it.
     - CUBE_HOLD and CUBE_RELEASE act only on the software hold that follows the back end.
     - ``review_br3_release_during_doppler``, ``review_br3_early_release_kept_hold``
   * - BR4
     - high
     - A front-end write error and a Doppler read error in the same cycle shared one report port, so one was lost and ERR_COUNT rose by one.
     - Separate write and read error ports, both counted, the write error first in AXI_ERR_INFO.
     - ``review_br4_write_and_read_error_same_cycle``
   * - BR5
     - medium
     - The 8-bit outstanding counts of the back-end write clients could wrap with 1,024 single-beat list bursts and late responses.
     - Each client has at most 64 bursts accepted and unanswered, and ctg_cube stops taking its requests there.
     - ``ports_write_responses_held_to_limit`` (CI) holds every write response until a client has 64 bursts open and checks at the port that no client exceeds 64. At seed 1 on commit 04e819e the front end, the write-back and the list reached 64, 50 and 60 bursts open at the port. Since commit e43d619 the cube checker asserts the limit in every full-build case. ``a_granted_limit`` allows no client more than 64 bursts granted and not answered. ``a_list_open_limit`` and ``a_list_stop_at_limit`` allow at most 64 list bursts taken at the port and not answered and none taken at that count, and ``a_wb_open_limit`` and ``a_wb_stop_at_limit`` do the same for the write-back at two bursts a record, counted from the client's first write-idle cycle after an abort. ``a_response_expected`` flags a write response without an outstanding burst. The proof ``ctg_cube_counts`` proves the same rules on the whole unit at the built queue depths (commit 9baf502, see :doc:`verification`, Formal proofs).
   * - BR6
     - medium
     - With DOPPLER of one frame overlapping the acquisition of the next and a 20 us write stall per chirp, a shared write buffer filled and chirps overran.
     - The front end has priority at every write burst and its own 64 KB buffer. Back-end writes only slow their own phase.
     - ``review_br6_stall_each_chirp_overlap``, ``review_br6_stall_random_overlap`` and ``review_br6_stall_each_chirp_overlap_s2_nc32``. The last one first failed at 8 GB/s, because the Doppler fetch's reads took the bandwidth the front end needed to drain its backlog, so back-end reads now also wait while the front-end write buffer holds more than 64 records. ``review_br6_stall_each_chirp_overlap_default`` (outside CI, default frame) passes on seeds 1 to 3 after that fix.
   * - BR7
     - medium
     - Tables 2 and 3 are not part of a generation, and the gap between two frames' DOPPLER phases is too short to reload them.
     - CTRL.BACKEND_PAUSE keeps queued frames out of DOPPLER while software loads the tables.
     - ``review_br7_pause_new_tables_and_size``, ``review_br7_long_pause_drops``
   * - BR8
     - medium
     - A frame that became done during an abort had no defined outcome.
     - It ends as done, is not queued and its buffer is released.
     - ``review_br8_done_during_abort``
   * - BR9
     - medium
     - The text claimed that a plateau of equal cells yields exactly one detection, which the 3 x 3 rule does not give for a plateau wider than one neighbourhood.
     - The claim was removed, and the 3 x 3 rule alone defines the result.
     - The model's unit cases and the NumPy check of the list.
   * - BR10
     - medium
     - A dropped frame could reload the cube addresses of a buffer whose frame was still queued for the back end.
     - A buffer keeps the addresses of the frame that took it until it is released.
     - ``review_br10_queued_frame_keeps_geometry``
   * - BR11
     - medium
     - During an abort a receiver could stop taking a transfer that its sender had to keep presenting, and ctg_dfft had no idle level.
     - Receivers take and discard during an abort, and ctg_dfft reports idle.
     - ``review_br11_abort_after_header``, ``backend_abort_mid_doppler`` and the unit suites' abort cases
   * - BR12
     - low
     - An abort in LIST after the header was issued left DETECTIONS and the list registers undefined.
     - No DETECTIONS, and the list registers keep their values.
     - ``review_br11_abort_after_header``
   * - BR13
     - low
     - After an abort or core reset in LIST, memory can hold an older header over a mix of records.
     - Software takes a list only after its DETECTIONS event, which the specification states. No hardware change.
     - No check. The rule binds software.
   * - BR14
     - low
     - When LIST_OVERFLOW was raised was not defined.
     - With DETECTIONS, and not for a discarded frame.
     - ``review_br11_abort_after_header``, ``backend_list_fill_at_m``
   * - BR15
     - low
     - The DOPPLER time bound had no number that a test could check.
     - 1.05 R S 16 Nc / 2 + (Gr + Tr + 4) Nc + 4,096 cycles.
     - The ``budget`` and ``budget_default`` cases of the ctg_dfft unit suite, where DOPPLER took 1.0002 to 1.0494 times its FFT cycles at five sizes, each within the bound and with no FFT cycle starved by the fetch (commit 0c8b758), and the ``throughput`` cases of the ctg_cfar unit suite, which require one cell taken every cycle.
   * - BR16
     - low
     - At Nc = 16 one exponent beat holds two segments, so a byte-level order check flagged a harmless read.
     - The rule covers only the bytes the Doppler fetch uses.
     - The order check of the back-end top-level cases.

Angle review
------------

The angle-estimation plan was reviewed after its specification was written and while ctg_aoa was designed.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - AR1
     - medium
     - With a small steering grid, 2 S single-beat reads at 16 outstanding and 150 ns take longer than the MACs (S = 12 with one vector and 1,024 detections), so the text's claim that the fetch is hidden was false and target 4 can be missed there.
     - :doc:`backend` gives the cost of a detection as the larger of its MAC cycles and its fetch time. The beat queues of the fetch hold 16 mantissa beats, so the 16 cube reads stay outstanding, and at Nc = 32 the exponents of a detection are read as one burst of S beats (14 reads instead of 24 at S = 12).
     - ``angle_ar1_fetch_s12_one_vector`` (CI) at R = 128, S = 12, Nc = 32, one vector and 1,024 detections takes 457,326 cycles against a bound of 459,296 (99.6 %) on commit 04e819e, against 506,828 before the exponent bursts. ``angle_ar1_fetch_s12_nc16_one_vector`` (CI) at R = 256 and Nc = 16 took 494,433 cycles (107.7 %) with the exponents read as 2 S single beats, and takes 455,400 (99.2 %) on 04e819e with one burst of ceil(S / 2) beats. At Nc = 64 the exponents are still read as single beats. ``angle_ar1_fetch_s12_nc64_one_vector`` (CI, R = 128) meets the bound at 888,101 against 891,834 cycles (99.6 %), and ``angle_ar1_fetch_s12_nc64_r64_one_vector`` (CI, R = 64) misses it at 494,693 against 459,296 cycles (107.7 %) on 04e819e and is listed as a known issue. The fetch keeps 15.5 of its 16 reads outstanding there, so only fewer reads a detection or more reads outstanding, both changes of the specification, would close it. ``angle_ar1_fetch_s12_vector_sweep`` (``make long``) meets the bound at 1 to 32 vectors at Nc = 32, at 98.1 % at most (commit 04e819e). The finding is therefore closed at Nc = 16 and 32 with a thin margin and open at Nc = 64 and R = 64.
   * - AR2
     - medium
     - The terms of target 4 were not defined where software and tests read them.
     - The measured results state the bound with its terms and the make target that measures it.
     - ``angle_target4_reduced``, ``angle_dr5_fetch_queue``, ``make target4``
   * - AR3
     - medium
     - Tables 4 and 7 depend on S, Nc and the slot map, which a new generation can change while a frame of the old one is queued.
     - Software reloads them with RUN clear and the back end drained, as :doc:`interface` states. The tables stay outside the generation.
     - No check. The reload is a rule for software.
   * - AR4
     - low
     - The ordering rule forbade every read after a write-back, which the angle fetch must do.
     - The rule covers the Doppler fetch, and the angle fetch reads after every write-back response.
     - ``angle_dr1_fetch_after_write_back``
   * - AR5
     - low
     - TABLE_DATA was said to write bits [15:0] only, while tables 4 to 6 hold 32-bit words.
     - TABLE_DATA writes the whole table word, and the register header gives the mask of each width.
     - ``angle_registers_and_tables`` reads back table words of both widths. No case writes a table with partial strobes.
   * - AR6
     - low
     - The value of an error beat in the angle path was not defined.
     - An error beat reaches the back end as all zero.
     - The ctg_aoa unit suite (error beats), and ``ports_angle_fetch_read_errors``, ``ports_angle_fetch_burst_errors`` and ``ports_angle_fetch_last_beat_error`` (CI), which compare the list of a frame with failed angle-fetch beats with the model given zeros for the bytes of those beats.
   * - AR7
     - low
     - The 16-bit saturation after calibration and phase correction clips a near-full-scale sample differently in each slot and moves the angle.
     - :doc:`backend` states the headroom that DOPPLER_SHIFT must give. No hardware change.
     - No check. The headroom is a rule for software.

Faults found after the reviews
------------------------------

These were found by a proof, by a top-level case or by reading the design against the specification, not by a review, and were fixed in the specification and the RTL in the same way.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - LF1
     - high
     - ABORT in LIST in the cycle the first record burst's beat is taken, with a second burst addressed and its length still in the burst queue's read stage. The writer went idle with that burst unsent, and with no more records the abort never ended (found by the k-induction proof of ctg_out_list).
     - The drain waits for the burst queue's level, and the queue is cleared in idle. :doc:`interface` (Back end) states that an abort completes every write burst already addressed.
     - Proof ``ctg_out_list``, ``review_list_abort_second_burst_addressed`` (CI), which hangs at two ABORT offsets on the writer before the fix.
   * - XF1
     - high
     - ABORT while markers and a closing beat are owed at the beat FIFO, then RUN at once. The specification did not say whether the abort forgets them, so a marker written after the abort's flush could pair with the first descriptor of the next run.
     - ABORT forgets every owed closing descriptor, closing beat and marker, writes no beat of a window opened before the stop, and completes only once both crossing FIFOs are empty (:doc:`interface`, Abort and Crossing backlog).
     - ``stream_abort_owed_marker_then_run``, ``review_abort_owed_marker_then_run`` (CI), checker properties of ctg_tmg, ctg_adc and ctg_ifm.
   * - XF2
     - medium
     - APPLY while descriptors of the older generation wait in the descriptor FIFO under a stall. The commit completed without counting them, so the older bank could be given to a new APPLY while its chirps were still to run.
     - A chirp runs with the generation its descriptor carries, the adoption is reported to the core only once every older descriptor has been read, and the commit counts those chirps (:doc:`interface`, Configuration generations).
     - ``stream_commit_over_descriptor_backlog``, ``review_commit_over_descriptor_backlog`` (CI), ``a_adopt_after_older_descriptors``.
   * - XF3
     - high
     - Two slots, a write stall from frame 1 to just before frame 4, so frames 3 and 4 are dropped on their held buffers. ctg_cube kept one dropped frame per buffer and forgot it when a late chirp of frame 2 arrived, so frame 4's chirp 0 was written over frame 2's kept cube. Two dropped frames of one buffer in flight overwrote the entry too.
     - ctg_seq names the frame, by number and generation, that writes each buffer, and ctg_cube writes a chirp only while its own frame writes its buffer, in whatever order chirps arrive (:doc:`units/cube`).
     - ``full_dropped_frames_never_written`` (CI), unit cases ``drop_late_chirps``, ``drop_two_per_buffer`` and ``drop_buffer_retaken``, ``a_record_of_owner`` and ``a_no_record_of_dropped_frame``.
   * - XF4
     - high
     - A frame with angles, then a frame with an empty list (or with AOA_CTRL.ENABLE clear). ctg_aoa loaded COUNT at every AOA start but cleared the fetch only when there was work, so the fetch read the list and issued thousands of cube reads outside every cube after the phase.
     - COUNT loads only with a start that has work, so between phases the fetch's read index equals COUNT.
     - ``angle_empty_list_after_detections`` (CI), unit case ``idle_phases``, ``a_list_reads_in_phase``, ``a_list_index_at_count`` and ``a_requests_in_phase``.
   * - XF5
     - high
     - FRAME_LIMIT 1, then CTRL = 0 and CTRL = RUN written back to back. A low of RUN shorter than an ADC period fell between two samples of the level, so no new run started and software waiting for FRAME_START waited for ever. In an open run the FRAME_LIMIT count did not restart.
     - Every fall of RUN also crosses as a toggle, and a seen toggle shows the engine RUN low for one cycle (:doc:`units/tmg`, Resets and abort).
     - ``run_clear_set_back_to_back`` (CI, both builds), ``a_run_clear_shows_run_low``.
   * - XF6
     - medium
     - ABORT whose stop comes one ADC cycle after a sample window opens. ctg_adc ended the cut on the registered window edge, which showed that chirp's opening a cycle late, so one sample of the cut chirp was written into the beat FIFO after the stop (the core's flush discarded it).
     - The abort is registered beside the window copy, and an opening registered with the abort no longer ends the cut.
     - ``abort_at_window_opening`` (CI, both builds), ``a_abort_cut_silent``.
   * - XF7
     - low
     - ABORT in AOA with reads in flight. ``a_list_room`` fired in the stop's first cycle, when the list queue is cleared while an entry read earlier arrives, and ``ctg_aoa_order_checker`` paired a later frame's beats with a request that ctg_cube had dropped. The design was correct.
     - Both checkers model the stop as ctg_aoa and ctg_cube carry it out. The properties still hold outside the stop.
     - ``angle_abort_in_phase_then_frame`` (CI), unit case ``abort_offsets``.
   * - XF8
     - medium
     - STATUS.RUNNING crossed from a decode of the engine state, which changes all three state bits at every chirp, so the synchronizer could catch a glitch low while the engine runs.
     - The running level comes from a flop (``running_q``). Every level that crosses through a two-flop synchronizer was checked to come from a flop (:doc:`synthesis`, Clock crossings).
     - ``a_running_exact``. A zero-delay simulation cannot show the glitch, so ``status_running_steady_in_run`` holds the rule only.
   * - XF9
     - medium
     - The timing reports turned recovery and removal off, and the unit layouts took the reset ports as false paths, so the release of the reset trees was timed nowhere.
     - Recovery and removal are checked after placement and routing at both corners, from the reset synchronizers in a build and from the reset ports, with input delays, in a unit run (:doc:`synthesis`).
     - ``make pnr`` of every routed unit (:doc:`synthesis`, Units after routing).
