Test plan
=========

Each rule of the design review and of :doc:`interface` that a test must show has a case here that forces it, with its configuration and the expected outcome. The front-end cases and those of the first back-end findings (DR1, DR7, DR8, the list header after the last record response, ties across the Doppler wrap, the list at M and M + 1, and the chapter example) are described with their results in :doc:`verification_tests`, and the other results are in :doc:`verification` and :doc:`verification_fft`.

Back end
--------

.. list-table::
   :header-rows: 1

   * - Case
     - Configuration and stimulus
     - Expected
   * - Angle after the write-back (DR1), ``angle_dr1_fetch_after_write_back``
     - S = 4, M = 1, one target in bin pair 0, the write-back responses of that pair held for twice the phase.
     - Every read of the detection's bytes is issued after the write-back response of its segment, and the list with its angle fields equals the model.
   * - Angle fetch queue (DR5), ``angle_dr5_fetch_queue``
     - N = R = 1,024, S = 1, Nc = 16, 16 steering vectors, 1,024 detections.
     - Latency within 1.1 x (Doppler FFT cycles + AoA MAC cycles) + 20,000 core cycles.
   * - Corner-turn look-ahead (DR6), ``budget`` of the ctg_dfft unit suite and ``backend_size_s1_nc256``
     - S = 1, Nc = 256 at R = 64, in the unit with its ports at full rate, and at the top level through the memory model.
     - DOPPLER within 1.05 R S 16 Nc / 2 + (Gr + Tr + 4) Nc + 4,096 cycles with no cycle of the FFT starved by the fetch (unit), and the write-back and map equal to the model (top). The planned top-level latency run at R = 512 was not written.
   * - Latency target, ``angle_target4_reduced`` (CI) and ``angle_target4_default`` (``make target4``)
     - Reduced frame in CI, default frame with 1,024 detections in release, memory at 8 GB/s with 150 ns read latency.
     - Last ADC sample to the detection interrupt within the bound of target 4.

Review findings of the back end
-------------------------------

Each finding of the back-end review that can be seen at the ports has a top-level case in the CI set of the full build. The cases use a reduced frame, take the expected cube, map and lists from the bit-true model, and take the rest from the interface rules. BR9, BR13, BR15 and BR16 have no case here, and BR5 is run by ``ports_write_responses_held_to_limit`` (Memory and register ports), with the limit asserted by ``a_granted_limit``, ``a_list_open_limit``, ``a_list_stop_at_limit``, ``a_wb_open_limit`` and ``a_wb_stop_at_limit`` of the cube checker and proved by ``ctg_cube_counts``.

.. list-table::
   :header-rows: 1

   * - Finding
     - Case
     - Configuration and stimulus
     - Expected
   * - BR6
     - ``review_br6_stall_each_chirp_overlap``, ``review_br6_stall_random_overlap``, ``review_br6_stall_each_chirp_overlap_s2_nc32``, and outside CI ``review_br6_stall_each_chirp_overlap_s4_nc32``, ``review_br6_stall_each_chirp_overlap_s2_nc32_16gbs``, ``review_br6_stall_each_chirp_overlap_s2_nc32_write_first``, ``review_br6_stall_each_chirp_overlap_default``, ``review_br6_stall_random_overlap_default``
     - N = 512, D = 2, S = 1, Nc = 16 (also S = 2 and 4 with Nc = 32, and the default frame), two frames at the shortest period, so frame 0's DOPPLER runs during frame 1's acquisition. A 20 us stall of AW and W at every ramp start, or at a random point of each chirp period. Memory at 8 GB/s, and 16 GB/s in one case to tell a bandwidth limit from an ordering fault. In the ``write_first`` case the memory serves write beats ahead of read beats.
     - Every front-end byte in the memory log and every write-back byte equal to the model, each cube byte written once by each. RD maps and lists equal to the model, no CHIRP_OVERRUN or other error. The S = 2 and S = 4 cases with Nc = 32 and the default frame stalled at every ramp start failed until back-end reads were made to wait for a front-end write backlog, and pass on seeds 1 to 3 since (commit f379e77).
   * - BR6 (overrun path)
     - ``review_overflow_frame_ends``
     - Front end alone, default chirps, S = 1, Nc = 16, two frames, one 300 us stall of AW and W from frame 0's second ramp.
     - CHIRP_OVERRUN raised, and both frames end with both buffers free. This failed (frame 1 never ended) until a chirp that loses beats at the ADC crossing was closed by a zero beat or sent as a marker, and passes since.
   * - BR6 (overrun path, values)
     - ``review_overflow_frame_ends``, and in the head build ``stream_stall_lost_beats``
     - As above with interference mitigation on (FACTOR 3, IFM_MIN 512, a four-entry taper) and an interfering chirp on every third chirp, and in the head build one 300 us ``m_axis_tready`` stall over default chirps.
     - Every chirp equals the model byte for byte for the way it crossed: whole, without a buffer half, or after losing its beats from some K, with the running averages that the chirps before it left. The head build takes the way from SAMPLES_LOST and NO_BUFFER in the packets, and the full build from FRAME_CHIRPS. FRAME_STATUS and FRAME_CHIRPS of each frame, IFM_HITS of the last frame, and the CHIRP_OVERRUN, FIFO_OVERFLOW and SKIPPED_CHIRPS counts follow from the same walk.
   * - BR6 (descriptor FIFO full)
     - ``review_descriptor_fifo_full``, and in the head build ``stream_descriptor_fifo_full`` and ``stream_descriptor_fifo_full_frame_aborted``
     - N = 128, D = 1, one slot, 16 loops, chirps 3.4 us apart, ten frames 56 us apart, back end off, interference mitigation on with an interfering chirp on every fifth chirp, one 300 us stall of AW and W, so more than four chirp descriptors wait at the crossing. In the head build one 300 us ``m_axis_tready`` stall from frame 0's second ramp, and one of 120 us from its twelfth ramp.
     - Skipped chirps, placed at their ramp starts by reading SKIPPED_CHIRPS back to back, follow the crossing rules: none, the whole frame (which ends dropped with only GEN, BUFFER, DROPPED and VALID), or a refused chirp and every later chirp of its frame, the refused chirp delivered as a closing chirp of zero records at its own loop and slot. Every frame ends once, every chirp that crossed equals the model as above, skipped chirps write nothing and send nothing, both buffers are free afterwards, the counts match, and frames that start a frame period after the stall run as without it. In the head build a frame still waiting for its last chirp when the frame two numbers later starts ends aborted then, with its remaining chirps still sent and FRAME_CHIRPS counting those sent before its end (the 120 us case requires such a frame).
   * - BR6 (descriptor FIFO full, ADC reset)
     - ``review_descriptor_fifo_full_adc_reset``
     - As above, with ``adc_rst_n`` alone low for about 40 ADC cycles 150 us into the stall. FRAME_LIMIT 3 and APPLY are written during the reset, so the first ADC-side activity after it is a run of three frames under the stall. When the stall has drained, APPLY starts a run of two frames.
     - SKIPPED_CHIRPS read in the first core cycle after the release equals the chirps skipped before the reset. Frames open at the reset end aborted unless their last chirp was delivered, the owed closing chirp is never delivered, and the walk holds across the reset with the averages kept and the DC estimate cleared. The last two frames run exactly, and their MMIC schedule is exact.
   * - BR6 (descriptor FIFO full, core reset)
     - ``review_descriptor_fifo_full_core_reset``
     - As above, with ``core_rst_n`` alone low for about 8 ADC cycles 150 us into the stall, and a read of SKIPPED_CHIRPS presented in the first core cycle after the pin rises. When the stall has ended, APPLY starts a run of two frames.
     - The read is taken in the third cycle and returns 0. FRAME_CHIRPS, FRAME_STATUS and every ERR_COUNT read 0, no write burst is issued between the reset and the next APPLY, the first APPLY makes generation 1, frame numbers go on, and the two frames run exactly with the averages cleared.
   * - AR1
     - ``angle_ar1_fetch_s12_one_vector``, ``angle_ar1_fetch_s12_nc16_one_vector``, ``angle_ar1_fetch_s12_nc64_one_vector``, ``angle_ar1_fetch_s12_nc64_r64_one_vector``, and outside CI ``angle_ar1_fetch_s12_vector_sweep``
     - N = R = 128, S = 12, Nc = 32, both CFAR arms off, one steering vector (2 to 32 in the sweep), a lattice of peaks over noise that gives exactly 1,024 detections, memory at 8 GB/s and 150 ns. The same lattice at Nc = 16 with R = N = 256, and at Nc = 64 with R = 128 and with R = 64 (N = 128).
     - Latency within the bound of target 4 and the list equal to the model. The CI case takes 99.6 % of the bound and the sweep 89.0 % to 98.1 % on commit 04e819e, so both pass. The Nc = 16 case took 107.7 % with the exponents read as single beats, and takes 99.2 % with the exponent bursts on commit 04e819e. At Nc = 64 the exponents are read as single beats, and on commit 04e819e the case at R = 128 takes 99.6 % and passes, while the case at R = 64 takes 107.7 %, fails and is listed as a known issue.
   * - BR1
     - ``review_br1_last_write_back_queued``
     - S = 4, Nc = 16, R = 64. AW held low for 20,000 cycles once the second-to-last write-back burst is taken.
     - BE_STATUS.PHASE reads DOPPLER during the stall. No list write before the last write-back response, and the results equal the model.
   * - BR2
     - ``review_br2_list_queued_last_record_slverr``
     - A noisy scene with at least 17 detections. AW held low for 3,000 cycles after every list address, and SLVERR on the last record.
     - The header is issued after every record response and carries BAD. AXI_ERR_INFO names the list client. The cover point ``c_list_held_by_slave`` of the cube checker fires, which is a list address held by the slave while the next list burst waits in ctg_cube.
   * - BR3
     - ``review_br3_release_during_doppler``, ``review_br3_early_release_kept_hold``
     - CUBE_HOLD set, five frames, and reads slowed so that frame 0 stays in DOPPLER up to frame 4. CUBE_RELEASE of A, then CUBE_HOLD cleared, during that phase. In the second case CUBE_HOLD stays set and only CUBE_RELEASE of A is written in frame 0's DOPPLER.
     - A stays held. Frames 2, 3 and 4 are dropped, every cube byte is written once by the front end, and both buffers are free after both back ends. In the second case the release meets no software hold, so A and B stay held after both back ends until a second CUBE_RELEASE.
   * - BR4
     - ``review_br4_write_and_read_error_same_cycle``
     - SLVERR on frame 1's first front-end burst and on a Doppler read beat of frame 0, presented by the memory in the same cycle.
     - ERR_COUNT[AXI_ERROR] is 2, AXI_ERR_INFO names the write, frame 1's FRAME_STATUS and both headers carry BAD.
   * - BR7
     - ``review_br7_pause_new_tables_and_size``, ``review_br7_long_pause_drops``
     - BACKEND_PAUSE set in frame 0's DOPPLER, tables 2 and 3 reloaded and Nc doubled by APPLY at PHASE 0, then the pause cleared. Also a pause over four frames.
     - Frame 1 runs with its own settings and the new tables, frames 2 and 3 with the new settings. Under the long pause frames 0 and 1 stay queued with both buffers held, frames 2 and 3 are dropped, and 0 then 1 run when it is cleared.
   * - BR8
     - ``review_br8_done_during_abort``
     - Front-end responses of frame 0 delayed by 20,000 cycles and ABORT written once every front-end burst is taken.
     - Frame 0 ends as done, is not queued, and its buffer is released. No read, no DETECTIONS, and a new run of two frames completes.
   * - BR10
     - ``review_br10_queued_frame_keeps_geometry``
     - Frame 0 queued by BACKEND_PAUSE, then APPLY of S = 4, Nc = 32 and new cube and list bases, frame 1 in B and frame 2 dropped on A.
     - Frame 0 is fetched and written back at its own addresses, nothing is read or written at the new A addresses, and both lists equal the model.
   * - BR11, BR12, BR14
     - ``review_br11_abort_after_header``
     - M = 1, two frames. Frame 1's header response held for 30,000 cycles and ABORT written while it is outstanding.
     - No DETECTIONS. LIST_FRAME, LIST_COUNT, LIST_OVERWRITES and the cycle registers keep frame 0's values, and LIST_OVERFLOW is neither raised nor counted for frame 1.

Crossing rules under ABORT and commit
-------------------------------------

These cases force the hazards of the crossing rules (see :doc:`interface`, Abort, Configuration generations and Crossing backlog) rather than waiting for them. They run in both builds, take every expected chirp from the model and are in the CI set.

.. list-table::
   :header-rows: 1

   * - Case
     - Configuration and stimulus
     - Expected
   * - ``stream_abort_owed_marker_then_run``, ``review_abort_owed_marker_then_run``
     - N = 128, S = 1, Nc = 16, short chirps, interference mitigation and the DC estimate on, one 300 us output stall (``m_axis_tready`` or AW and W). ABORT and APPLY are written once FIFO_OVERFLOW has counted three chirps under the stall, at a random point inside the next chirp's window, and RUN as soon as a STATUS read shows ABORT_BUSY clear.
     - The stop cuts a window (the case fails otherwise). The abort adds no FIFO_OVERFLOW, nothing of the old run is sent or written once ABORT_BUSY reads 0, the new run starts within 8 ADC cycles of RUN, and every chirp of it equals the model with the DC estimate that the cut window left.
   * - ``stream_commit_over_descriptor_backlog``, ``review_commit_over_descriptor_backlog``
     - The same stall over a run of three generations with different range-bin selections. Frame 1 of generation 1 is refused part way, its descriptors wait across the adoption of generation 2, and generation 3 is queued behind it.
     - Every chirp runs with the generation its descriptor carries and equals the model. GENERATION.ENGINE and COMMITTED do not move while chirps of generation 1 are unread.
   * - ``review_list_abort_second_burst_addressed``
     - Full build, S = 2, Nc = 16, N = 128, 64 bins, M = 11, a list base that splits the list into bursts of 8, 1 and 2 beats across a 4 KB boundary, list write data paced to one beat in three cycles. ABORT is written at every offset from 120 to 170 cycles after the last write-back response, one frame per offset, and the next frame runs whole.
     - Every abort ends within 1,000 core cycles with nothing outstanding and no traffic after it, no DETECTIONS, and the next frame's write-back, map, list and header equal to the model. On the writer before its drain fix the offsets 142 and 143 hang with a two-beat burst addressed and never sent.
   * - ``abort_at_window_opening``
     - N = 128, S = 1, Nc = 16, FRAME_LIMIT 1, IDLE 480 to 511 so that chirp 0 is delivered before chirp 1's window opens, TX_LEAD equal to IDLE so that the enables stay on from the frame start to the stop, D of 1, 2 and 4 with ADC_START 3 and 4. Each round runs one frame and writes ABORT so that the engine stops from 8 ADC cycles before to 3 after the opening of chirp 1's window, then RUN once ABORT_BUSY reads 0. The stop is taken from the MMIC outputs, and the lag from the write to it is learnt round by round, until each of the 12 offsets has been met with each of the 6 settings, in at most 144 rounds. One whole frame follows the last round.
     - The schedule exact up to the stop, no output after it, and the stop within 4 ADC cycles of the write. Chirp 0 of every aborted frame equal to the model and nothing of chirp 1 sent or written, FRAME_ABORTED for every frame and no other error, the whole frame equal to the model, and no assertion of a bound checker.

Run control
-----------

These cases hold the engine to the run rules of :doc:`interface` (Frame starts and overrun, and STATUS) where RUN changes faster than an ADC period. They run in both builds, take every expected chirp from the model and are in the CI set.

.. list-table::
   :header-rows: 1

   * - Case
     - Configuration and stimulus
     - Expected
   * - ``run_clear_set_back_to_back``
     - The small frame (one slot of 16 chirps at N = 128, no dither) with FRAME_LIMIT 1. Once STATUS.RUNNING reads 0 after a run, CTRL = 0 and CTRL = RUN are written with valid from a chosen core cycle and ``bready`` high, the second response 5 to 40 core cycles after the first, one gap a round, and then 5, 6 and 7 cycles eight more times each, 60 rounds in all. A gap of 5 is the least the register port gives for two writes back to back, and only gaps under one ADC period (7.68 core cycles) can hide a low RUN from the engine. Then the same pair 5 cycles apart in mid-frame, with FRAME_PERIOD 2,000 cycles above the frame: in an open run followed in the same frame by APPLY of FRAME_LIMIT 3, and in the second frame of a run of FRAME_LIMIT 3.
     - Every round starts a new run, with ``sync_out`` within 8 ADC cycles of the RUN write response, FRAME_START with the next START_NUMBER, an exact schedule of one frame, and packets or cube equal to the model. After a restart in mid-frame the frame in progress completes and exactly three frames follow, then RUNNING reads 0 and the outputs stay inactive. In the open run the new generation's first frame starts where the old grid puts it. For the limited run the specification gives no start cycle, so the case notes it.
   * - ``status_running_steady_in_run``
     - Two slots of 16 loops at N = 128 with IDLE 16 to 23 and dither, FRAME_PERIOD the length of a frame with the middle dither of frames 0 to 4, so that frames with more dither delay their successors and the others wait for their start, and FRAME_LIMIT 3 applied in frame 2. STATUS is read back to back through the run, about 1.3 reads an ADC cycle.
     - The schedule of the six frames, and RUNNING set in every read taken from the first ramp start to the last cycle of the last chirp. A glitch of a decoded level ahead of its synchronizer cannot be seen in a zero-delay simulation, so the case holds the rule but would not catch that fault.

Peak rate, frame reports and full lists
---------------------------------------

Several units now register their inputs, which moves internal cycles at the crossing FIFOs, the frame registers of ctg_seq, the range-FFT input, the cube intakes and the angle result read. These cases pin the affected behaviour at the ports. They are in the CI set, take every expected chirp, cube byte and list from the model, and take the rest from :doc:`interface`.

.. list-table::
   :header-rows: 1

   * - Case
     - Configuration and stimulus
     - Expected
   * - ``stream_peak_beat_rate``, ``full_peak_beat_rate``
     - The highest beat rate the settings allow: N = 1,024, D = 1, IDLE 16, ADC_START 0, RAMP_LEN 1,024, no dither, one slot of 16 loops, three frames back to back (FRAME_PERIOD equal to the frame), all 16 lanes driven by a random scene. No output stall.
     - No beat lost at the crossing: FIFO_OVERFLOW and SKIPPED_CHIRPS stay 0 and no chirp is flagged SAMPLES_LOST. The range FFT needs 8 N + 2 cycles a chirp against 7,987 between chirps, so by the timing in :doc:`units/rfft` chirps 3, 7, 11 and so on of the run find no buffer half. The head build requires exactly those chirps flagged NO_BUFFER, the full build four such chirps a frame in FRAME_CHIRPS. Every other chirp equals the model, and every frame ends done.
   * - ``stream_peak_beat_rate_stall``, ``full_peak_beat_rate_write_stall``
     - As above with interference mitigation on and an interfering chirp on every third chirp, and one 300 us stall of ``m_axis_tready`` (head) or of AW and W (full) from frame 0's second ramp.
     - Only the shedding of the crossing rules: every chirp that crossed equals the model for the way it crossed (whole, without a buffer half, after losing beats from K, or as a closing chirp, which can also find no buffer half), frames skipped whole end as dropped, every frame ends, the counts and SKIPPED_CHIRPS match, and the full build leaves both buffers free.
   * - ``stream_frame_reports_across_generations``, ``full_frame_reports_across_generations``
     - One run of six frames in three generations, two frames each. Each APPLY is written during the second frame of the generation before, at least 96 core cycles ahead of the boundary. The generations differ in slots, loops, decimation, range selection, profiles, dither and FRAME_PERIOD, and in the full build in the cube and list bases. The last generation has FRAME_LIMIT 2. The full build runs the back end on every frame. Every rise of ``irq`` reads IRQ_STATUS, START_NUMBER, START_GEN, FRAME_STATUS, FRAME_NUMBER, FRAME_TIME and ACQ_CYCLES (and LIST_FRAME in the full build) at once, then clears the bits it read.
     - At each FRAME_START the frame's own number and generation, at each FRAME_DONE the frame's number, generation, buffer and timestamp with no error flag, at each DETECTIONS the frame's LIST_FRAME, all in frame order. ACQ_CYCLES covers at least the frame's first ramp to its last sample. The MMIC schedule follows each generation from its boundary, and no frame starts after the sixth. Packets (head) or the write-back and list header and records of every frame (full) equal the model, the header carrying the frame's number, timestamp and generation. GENERATION reads 0x030303 at the end.
   * - ``stream_irq_clears_meet_events``, ``full_irq_clears_meet_events``
     - 32 small frames. W1C writes of FRAME_START and FRAME_DONE go out back to back with no valid delay, one every 6 core cycles on average, over the whole run.
     - A clear that meets an event in its own cycle leaves the bit set, so every event shows as a rise of ``irq``: exactly one rise within 400 core cycles after each first ramp and 64 rises in all.
   * - ``full_cube_releases_meet_ends``
     - Full build, two slots of 16 loops at N = 128 with 64 bins, six frames through the back end with CTRL.CUBE_HOLD set. CUBE_RELEASE of both buffers goes out back to back over the whole run, about 68,000 writes, so releases meet the cycles in which frames and back ends end.
     - A release acts only on a buffer kept for software. No frame is dropped, no error is raised, each frame's RD map at the CFAR input and its list read at its DETECTIONS equal the model, and CUBE_STATUS reads 0 once the back end is idle.
   * - ``full_abort_with_doppler_reads_in_flight``
     - Full build, two slots of 16 loops at N = 128 with 64 bins, the back end on, reads answered 2,000 core cycles late so that the Doppler fetch holds 16 reads outstanding and its next requests wait in the core. ABORT is written 40, 300, 700, 1,500, 2,600, 4,000, 6,500 and 9,000 cycles after BE_STATUS shows DOPPLER, one frame each, and a clean frame follows each abort.
     - Every abort completes within 200,000 cycles with nothing outstanding, no traffic after it, BE_STATUS and CUBE_STATUS at 0 and no DETECTIONS, and each clean frame's write-back, map and list equal the model. On commits ac1c780 and a9c213f the first abort never completes, with ABORT_BUSY set, every read answered and BE_STATUS at DOPPLER, also with the usual latency at 40 cycles. From e9b7753 every abort completes, and the case passes at seeds 1 to 5 on the RTL of e9b7753, with ABORT_BUSY clear 647 to 2,129 cycles after the write at seed 1. The run after each clean frame now clears RUN and waits for STATUS.RUNNING to fall before setting RUN again, because a run that ended at FRAME_LIMIT keeps RUN set.
   * - ``full_list_1024_angles_grid``
     - N = R = 1,024, two slots of 16 loops, noise at -35 dBFS with both CFAR arms off, so about 1,800 cells are local maxima and the list of M = 1,024 is full. AOA on with an 8 by 4 grid of steering vectors for the array geometry, random calibration near unity and the nominal TDM steps.
     - The write-back, the 1,024 records with their angle fields and the header (LIST_OVERFLOW and the overwrite count) equal the model byte for byte, each written once by the list client. LIST_COUNT, LIST_OVERWRITES and LIST_FRAME match, and LIST_OVERFLOW is the only error.

Dropped frames, empty lists and aborts in AOA
---------------------------------------------

These cases hold three rules to their outcome at the ports. They are in the CI set of the full build and take every expected cube, map and list from the model.

.. list-table::
   :header-rows: 1

   * - Case
     - Configuration and stimulus
     - Expected
   * - ``full_dropped_frames_never_written``
     - Two slots of 16 loops at N = 128, D = 1, 48 bins, IDLE 16 to 23 ADC cycles (drawn), no dither, interference mitigation and the back end off, FRAME_LIMIT 5 and FRAME_PERIOD 5 to 54 ADC cycles longer than the frame (drawn). AW and W are held low from the middle of frame 1 until 6 to 7 us before frame 4's first ramp start, and CTRL.CUBE_HOLD is set when they are released. A second run of seven frames holds them until 6 to 7 us before its frame 6, two frame periods longer, so frames 3 and 5 of that run are dropped on one buffer while chirps of frame 3 are still on their way, and 4 and 6 on the other.
     - Frames 3 and 4 (3 to 6 in the second run) meet their buffers still written by frames 1 and 2 and end dropped, each counted once in ERR_COUNT[FRAME_DROPPED]. Nothing of a dropped frame is written: no front-end write address falls in a buffer after the end of frame 1 or 2, the last frame to take it. Every front-end write lies in one of the two cubes and is answered. Both buffers stay kept, and every chirp of frames 1 and 2 in them equals the model for the way it crossed (the walk of :doc:`verification_tests`, Crossing backlog), with the counts that walk gives.
   * - ``angle_empty_list_after_detections``
     - S of 1 or 2 (drawn), Nc = 16, N = 128 with 8 bins, BACKEND.ENABLE and AOA_CTRL.ENABLE set, a 2 x 2 grid of random steering vectors with random calibration and TDM steps, FRAME_LIMIT 1, reads answered after 30 cycles. Each frame is a new generation, applied with RUN clear, and RUN is cleared and set once CONFIG_APPLIED is raised. Frame 0 has CFAR_CTRL 0x100, so every local maximum of the noise is listed (14 to 21 at seeds 1 to 3). Frame 1 has CFAR_CTRL 0x111 and CFAR_SCALE 0xFFFFFFFF, and its list is empty. Frame 2 is as frame 0, and frame 3 as frame 0 with AOA_CTRL.ENABLE clear.
     - Write-back, RD map and list of each frame equal to the model. After the last write-back response a frame reads S + ceil(S / 2) beats per detection with angles on, and nothing with an empty list or with angles off, counted up to 30,000 cycles after its DETECTIONS. No read outside the frame's cube, BE_STATUS idle and no AXI_ERROR.
   * - ``angle_abort_in_phase_then_frame``
     - S = 2, Nc = 16, N = 128 with 8 bins, both CFAR arms off (13 to 21 detections at seeds 1 to 6), a 2 x 2 grid, reads answered after 58 cycles. ABORT is written 0 to 200 core cycles (drawn) after BE_STATUS first reads PHASE 2, ABORT_BUSY is awaited, and a frame of a new generation follows with no reset. Three rounds.
     - After each abort no DETECTIONS and LIST_FRAME unchanged, nothing outstanding, BE_STATUS idle and CUBE_STATUS 0. The next frame's write-back, RD map and list, every angle field included, equal the model, and no assertion fires. At least one abort must meet the back end before its list is done.

Where requests meet
-------------------

Each place where :doc:`interface` orders two requests on one register, table, buffer or port has the CI case below for its stated outcome. The core cycle of an event is not visible at the ports, and a clear one cycle before the event gives the same reads as a correct same-cycle merge. For ERR_STATUS, ERR_COUNT and SKIPPED_CHIRPS the cases place the event through the rise of ``irq`` that the same event causes (see ``registers_err_clears_meet_events``).

.. list-table::
   :header-rows: 1

   * - Requests
     - Stated outcome
     - CI case
   * - Shadow writes and APPLY while a frame runs
     - Writes before the APPLY is taken belong to the generation, an APPLY answered 96 or more core cycles before a boundary is adopted there, and each frame uses one generation
     - ``apply_at_boundary_sweep``, ``commit_waits_for_adoption``, ``*_frame_reports_across_generations``
   * - APPLY while a commit is pending, and further APPLY writes
     - Queued with COMMIT_PENDING and APPLY_QUEUED, merged, and taken when the commit completes
     - ``*_commit_over_descriptor_backlog``, ``size_switch_large_small_large``
   * - ABORT against a pending commit, and ABORT with APPLY in one write
     - The commit and a queued APPLY are cancelled, LAST_TAKEN and COMMITTED return to ENGINE, and the APPLY of the same write is taken when the abort completes
     - ``dr2_abort_then_apply``, ``*_abort_owed_marker_then_run``
   * - RUN with ABORT in one write, a second ABORT, and ABORT against an ADC reset
     - RUN is not kept, a second ABORT leaves the engine stopped with RUN clear, and an abort that meets an ADC reset completes while the reset is held, each frame counted once as aborted
     - ``abort_meets_run_abort_and_adc_reset``
   * - Several frames ending in one core cycle
     - Recorded one per cycle, each counted once, and FRAME_STATUS, FRAME_NUMBER, FRAME_TIME and FRAME_CHIRPS describe one frame
     - ``stream_abort_ends_two_frames``
   * - A reset of either domain against a commit
     - The commit is cancelled, an APPLY written during an ADC reset is taken at the release, and a configuration that crossed within three ADC cycles of a core reset is never adopted
     - ``dr2_adc_reset_then_apply``, ``review_descriptor_fifo_full_adc_reset``, ``dr3_core_reset_before_boundary``
   * - A W1C write to IRQ_STATUS and an event in the same cycle
     - The bit stays set
     - ``*_irq_clears_meet_events``, and ``registers_err_clears_meet_events`` for ERR_STATUS
   * - A write to ERR_COUNT or SKIPPED_CHIRPS and an event in the same cycle, two events in one cycle
     - The count reads 1, and two events count two
     - Two events in one cycle: ``review_br4_write_and_read_error_same_cycle``. A write to ERR_COUNT against an event: ``registers_err_clears_meet_events``. A write to SKIPPED_CHIRPS against a skipped chirp: ``stream_skipped_clears_meet_chirps`` (head build).
   * - ERR_COUNT and SKIPPED_CHIRPS at their limits
     - The count holds at 0xFFFF (ERR_COUNT) or 0xFFFFFFFF (SKIPPED_CHIRPS), and a write clears it there
     - ERR_COUNT: ``registers_err_count_saturates``. SKIPPED_CHIRPS needs 2\ :sup:`32` - 1 skipped chirps, which no simulation reaches, and is not checked.
   * - ABORT between a frame's start cycle and its first ramp start
     - The frame is not reported, and its number and dither go to the next frame
     - ``registers_abort_before_first_ramp``
   * - A read and a write in the same cycle
     - The write is performed first
     - ``registers_port_reads_meet_writes``, ``registers_port_side_effects_meet``, with arrival taken as the handshake (see Memory and register ports)
   * - Table access against a running owner
     - SLVERR with CONFIG_REFUSED and INDEX unmoved while the owner is busy, accepted otherwise
     - Table 0 ``frontend_range_window_table``, table 1 ``frontend_ifm_blanking``, tables 2 and 3 ``backend_registers_and_tables``, tables 4 to 7 ``angle_registers_and_tables`` and ``angle_tables_written_during_doppler``
   * - A frame start against a held buffer
     - The frame is dropped, takes no buffer and writes nothing
     - ``full_held_buffer_drop``, ``full_dropped_frames_never_written``, ``review_br7_long_pause_drops``, ``review_br3_release_during_doppler``
   * - CUBE_RELEASE and CUBE_HOLD against buffers that the front end writes or the back end holds
     - Only the software hold is released
     - ``review_br3_release_during_doppler``, ``review_br3_early_release_kept_hold``, and ``full_cube_releases_meet_ends`` for releases in every cycle of a run, which the ports cannot place against the cycle a frame ends
   * - ABORT or an ADC reset against a frame that is writing, done or queued
     - An aborted frame frees its buffer whatever CUBE_HOLD, a frame done during an abort is not queued, and an ADC reset leaves the back end alone
     - ``full_adc_reset_mid_frame``, ``full_drop_pending_frame_restart``, ``review_br8_done_during_abort``, ``backend_adc_reset_mid_list``
   * - Front-end writes against back-end writes and reads on the AXI master
     - The front end has priority, and Doppler and angle reads wait while more than 64 records are buffered
     - ``review_br6_stall_each_chirp_overlap``, ``review_br6_stall_random_overlap``, ``review_br6_stall_each_chirp_overlap_s2_nc32``
   * - List records against the header, and ABORT against the list writer
     - The header follows every record response, every addressed burst completes, and no DETECTIONS or LIST_* update follows an abort
     - ``backend_list_record_slverr``, ``review_br2_list_queued_last_record_slverr``, ``review_br11_abort_after_header``, ``review_list_abort_second_burst_addressed``
   * - A write error and a read error in the same cycle
     - Both counted, AXI_ERR_INFO names the write
     - ``review_br4_write_and_read_error_same_cycle``
   * - ABORT against Doppler reads in flight
     - New reads stop, every outstanding response is waited for, and the abort completes
     - ``full_abort_with_doppler_reads_in_flight``, ``backend_abort_mid_doppler``
   * - ABORT against angle reads in flight
     - The abort completes with nothing outstanding, and the next frame's angles equal the model
     - ``angle_abort_in_phase_then_frame``
   * - APPLY or ABORT against descriptors and beats waiting at the crossing
     - Each chirp runs with its descriptor's generation, and nothing of an aborted run crosses after it
     - ``*_commit_over_descriptor_backlog``, ``*_abort_owed_marker_then_run``, ``*_abort_marker_backlog_*``

Memory and register ports
-------------------------

These cases drive the handshakes of the two bus ports to their limits and take the expected results from the model and from :doc:`interface` alone. Each memory-port case runs two frames of two slots of 16 loops at N = 128 with 64 bins through the back end (buffers A and B) and is compared as the back-end cases are: every write-back byte equal to the model and written once by each of the front end and the write-back, the RD map at the CFAR input, the list and its header written once by the list client, the order checks of the memory log, both buffers free and nothing outstanding at the end. The port checks of the harness memory run throughout, among them ``m_axi_rready`` high outside reset. They are in the CI set of the full build, except the two larger random cases, which take more than a minute each.

.. list-table::
   :header-rows: 1

   * - Case
     - Configuration and stimulus
     - Expected
   * - ``ports_read_data_back_to_back``
     - Read data held back for 2,000 core cycles in every 2,600 with the memory above one beat a cycle, so the fetch's outstanding bursts return in long runs of R beats in consecutive cycles.
     - Both frames equal to the model, no error counted, and a run of at least 64 R beats (the stimulus check).
   * - ``ports_write_responses_bunched``
     - Every write response held back for 1,500 cycles in every 2,000 over the whole run, and 200 to 900 cycles of extra latency for the write-back and list clients.
     - As above, and a run of at least 16 B handshakes in consecutive cycles.
   * - ``ports_write_responses_held_to_limit``
     - One slot of 64 loops with 128 bins, noise at -35 dBFS and both CFAR arms off, so each frame lists several hundred records in more than 64 list bursts. Every write response is held back until one write ID has 64 bursts taken and not answered, or no write address has been taken for 500 cycles with bursts open. The held responses then leave in consecutive cycles, and the next hold begins once every burst open at the release is answered, over the whole run.
     - As above, at most 64 bursts taken and not answered for each of the front end, the write-back and the list (counted at the port by AWID, from the AW handshake to the B handshake), and nothing outstanding at the end. The stimulus check requires at least one release on a stopped write address channel and at least 50 open bursts of the write-back and 60 of the list. :doc:`units/cube` stops granting them at 50 and 60 open bursts since commit e43d619 (48 for the write-back from 6ca84a6 to e43d619). The cube checker asserts the same limit of 64 inside the unit, and ``ctg_cube_counts`` proves it (see Formal properties). At seed 1 on commit 04e819e the case passes with the front end, the write-back and the list at 64, 50 and 60 open bursts.
   * - ``ports_readies_toggle_every_cycle``
     - ``m_axi_awready``, ``wready`` and ``arready`` high only in every other cycle over the whole run.
     - As above.
   * - ``ports_readies_low_long``
     - AW and W held low together, and AR alone, for 2,000 to 7,680 cycles at a time with gaps of 500 to 4,000 cycles, each on its own random plan over the whole run.
     - As above.
   * - ``ports_random_handshakes``, and outside CI ``ports_random_handshakes_s12_nc16`` and ``ports_random_handshakes_default``
     - Every 1,000 to 3,000 cycles each channel draws a new behaviour: readies toggling or not, AW and W ready in 30 to 100 % of cycles, AW and W or AR held low for 500 to 5,000 cycles, B responses or R data held back for 200 to 2,000 cycles, at a memory bandwidth drawn from 8 to 40 GB/s. The cases outside CI run the same over 12 slots of 16 loops with 128 bins and over the default frame. Over the default frame the chirps come at that frame's data rate (D = 2, a chirp every 1,225 ADC cycles or 24.5 us), and while they come the drawn AW, W and B behaviour takes effect only in one window of 7,680 cycles (20 us) at a random point inside each chirp period, which is the write stall that the cube writes must ride out. Outside the windows those channels are left alone, and the read channels keep their draws throughout. They are left alone before the first ramp start too, and from two chirp periods after the last ramp start they take their draws in full again, so the back end's last writes still meet them.
     - As above. Before it was bounded, with the case at D = 1 and its draws unbounded, ``ports_random_handshakes_default`` failed at seeds 3 and 5 on commit 8f6c0b4 with chirps overrun. At seed 3 the drawn stalls refused W beats for longer than the 20 us once per chirp that :doc:`interface` promises, at twice the default frame's data rate. As bounded it passes at seeds 1 to 5 (commit e43d619).
   * - ``ports_random_handshakes_angles``
     - The same behaviour drawn over one frame of S = 3, Nc = 64 and 32 bins with AOA on, a 5 by 3 grid, random calibration and random TDM steps, so the angle fetch meets it too.
     - The list with its angle fields equal to the model byte for byte, and no error but LIST_OVERFLOW.
   * - ``ports_doppler_fetch_read_errors``
     - SLVERR on one random mantissa beat and DECERR on one random exponent-plane beat of frame 1's Doppler fetch.
     - Frame 0 equal to the model. Frame 1 completes with BAD in its header and COUNT equal to LIST_COUNT, its write-back written once and equal to the model outside the segments whose input a failed beat carried. At Nc = 16 an exponent-plane beat holds the bytes of two segments, and the ports cannot tell which segment's read took the error, so those segments, the map and the records of frame 1 are not compared here. ERR_COUNT[AXI_ERROR] is 2, ERR_STATUS.AXI_ERROR and IRQ_STATUS.ERROR are set, and AXI_ERR_INFO names the Doppler client with the response of the first failed beat.
   * - ``ports_doppler_fetch_errors_zeroed``
     - The same at S = 2, Nc = 32 and 32 bins, where each exponent-plane beat holds the bytes of one segment, over a scene with four more targets inside the map. BACKEND_PAUSE holds both back ends until both front ends are done, and each failed beat is drawn among those whose zeros change frame 1's write-back in the model.
     - Frame 0 equal to the model. Frame 1's write-back, RD map, list and header equal to the model that takes each failed beat as zero in the range cube, with BAD in the header, each failed beat read exactly once, and the counts and status as above.
   * - ``ports_write_back_write_errors``
     - SLVERR on the write-back burst of one random record and DECERR on one random exponent write of frame 1's write-back.
     - Both frames equal to the model, frame 1's header with BAD. The counts and status as above, AXI_ERR_INFO naming the Doppler client with the first response given.
   * - ``ports_list_write_errors``
     - SLVERR on the list burst that holds one random record of frame 1, and DECERR on its header.
     - Both lists equal to the model, frame 1's header with BAD from the record, DETECTIONS raised for both frames, and AXI_ERR_INFO naming the list client with SLVERR.
   * - ``ports_angle_fetch_read_errors``
     - Angle fetch errors (see below) at S = 2, Nc = 64, a 5 by 3 grid: SLVERR on the mantissa beat of one slot of one detection, and DECERR on the exponent-plane beat of one slot of another or the same detection.
     - As below.
   * - ``ports_angle_fetch_burst_errors``
     - The same at S = 5, Nc = 16, an 8 by 2 grid, where each detection's exponent bytes are read as one request of ceil(S / 2) beats: SLVERR on every beat of one detection's exponent burst and DECERR on every beat of another's.
     - As below.
   * - ``ports_angle_fetch_last_beat_error``
     - The same at S = 4, Nc = 32, a 4 by 4 grid, SLVERR on the last beat of the last angle-fetch read of the frame.
     - As below.

The three angle-fetch cases run two frames of 32 bins with AOA on, random steering words, calibration near unity, random TDM steps and M = 1,024, over a scene with four more targets inside the map. BACKEND_PAUSE holds both back ends until both front ends are done, so the model's list of frame 0 is known before its angle fetch. The errors go to frame 0. The memory gives each error on the planned beat of the planned read as the read is taken, with the beat's true data on ``m_axi_rdata``, and a single-beat error is placed only on a beat whose zeros change the detection's angle fields in the model. The memory log must show the angle fetch after the last write-back response of the frame, in list order, each detection reading exactly its S mantissa beats and the exponent-plane beats that hold its S bytes. Expected:

* Frame 0's write-back and RD map equal to the model. Its list equal to the model with zeros in place of the 32 bytes of each failed beat of a detection's own fetch (mantissa bytes of the record half, or the exponent bytes the beat holds), the other fields of the records unchanged, and BAD in the header.
* ERR_COUNT[AXI_ERROR] equal to the failed beats, ERR_STATUS.AXI_ERROR and IRQ_STATUS.ERROR set, AXI_ERR_INFO naming client 3 with the response of the first failed beat, and ``irq`` (IRQ_ENABLE.ERROR alone) low until that beat, high after it and low again 4 cycles after IRQ_STATUS.ERROR is cleared. No other error is counted.
* Frame 1 exact: write-back, RD map, list with its angle fields and LIST_* registers equal to the model, no BAD in its header, and FRAME_STATUS of frame 1 valid without BAD.

The register-port cases run on both builds with a script that times each of AW, W and AR to the core cycle, each transfer held valid until it is taken. They use FRAME_PERIOD, FRAME_LIMIT and SYNC_TIMEOUT, which are full-width read-write registers of both builds, and the unmapped address 0xFF0. Every write must be answered in order after both of its handshakes with its own response, and B and R must hold until taken.

.. list-table::
   :header-rows: 1

   * - Case
     - Configuration and stimulus
     - Expected
   * - ``registers_port_aw_before_w``, ``registers_port_w_before_aw``
     - One write at a time to each register and to 0xFF0, with AW ahead of W (or W ahead of AW) by 1, 2, 7, 64, 500 and 3,000 cycles.
     - OKAY (DECERR at 0xFF0), each register reading back its own data.
   * - ``registers_port_aw_w_same_cycle``
     - AW and W in one cycle, eight writes presented one after the other, then eight presented all at once so that later writes wait behind a response.
     - Eight responses in order, and each register reading back the data written to it last.
   * - ``registers_port_writes_bready_low``
     - Eight writes presented at once, OKAY and DECERR interleaved, with ``bready`` low for 3,000 cycles, then eight more with ``bready`` high in every other cycle.
     - The first response taken in the cycle ``bready`` rises, every response given to its own write in order, and the last data of each register read back.
   * - ``registers_port_reads_meet_writes``
     - A read of the register that a write changes, presented 3 and 1 cycles before the write, with it, and 1 and 3 cycles after it, then a read behind a write whose response waits 1,000 cycles for ``bready``.
     - The write is performed first when the read and the write arrive in the same cycle, and otherwise in arrival order, so a read taken before the write returns the old value and any other the new one. The read behind the held response returns the new value.
   * - ``registers_port_side_effects_meet``
     - A read of TABLE_DATA (taper table) presented 1 cycle before, with and 1 cycle after a write to it, and likewise a read of ERR_COUNT[CONFIG_REFUSED] at 2 against a write that clears it.
     - The same order as above. A TABLE_DATA read taken before the write returns the entry at INDEX and the write lands in the next entry, otherwise the write lands at INDEX and the read returns the next entry, and INDEX ends two on. The ERR_COUNT read returns 2 when taken before the write and 0 otherwise, and the count reads 0 afterwards.
   * - ``registers_port_first_cycle_after_reset``
     - A write and a read of one register presented together from the first core cycle after ``core_rst_n`` alone, ``adc_rst_n`` alone and both rise, three times each.
     - After a core reset, alone or with the ADC reset, the first handshake is in the third cycle after the pin rises. After an ADC reset alone the port answers at once. The read returns the data of the write in every case.
   * - ``registers_err_clears_meet_events``
     - A slave with no ``sync_in`` and SYNC_TIMEOUT 64 raises SYNC_TIMEOUT every 64 ADC cycles, with IRQ_ENABLE.ERROR alone. Before each event IRQ_STATUS.ERROR is cleared, and a W1C of ERR_STATUS.SYNC_TIMEOUT or a write of ERR_COUNT[SYNC_TIMEOUT] (after a clear of the count) is presented 6 cycles before to 6 cycles after the place that meets the predicted event, twice each. The event's cycle is the rise of ``irq``, and the cycle in which a write acts is placed by the fall of ``irq`` after a W1C of IRQ_STATUS.ERROR with no event near (4 cycles after the write is taken in ``make -C dv/tests run-case`` at seeds 1 to 3 of both builds on the RTL of 4db2d99). The reading assumes that an event sets IRQ_STATUS.ERROR in the cycle it sets ERR_STATUS and ERR_COUNT, and that a write to any of the three acts in the same cycle after its handshake.
     - A write that acts in the cycle of the event or before it leaves the bit set and the count at 1, a later one leaves the bit clear and the count at 0. The sweep must meet the event in its own cycle at least once for each register.
   * - ``stream_skipped_clears_meet_chirps``
     - Head build. One slot of 64 loops at N = 128, IDLE 120, no dither, FRAME_PERIOD 8,000 ADC cycles above the frame, 16 frames. ``m_axis_tready`` is held low from each frame's start to its last chirp's end, so the descriptor FIFO fills and the frame skips its later chirps. IRQ_STATUS.ERROR is cleared 40 ADC cycles after each chirp start of frame 1, which finds the first skipped chirp (chirp 22 at seeds 1 to 3) as the one that moves SKIPPED_CHIRPS, and the rise of ``irq`` from its FIFO_OVERFLOW 22 to 23 core cycles after the core edge of its ramp start. In frames 2 to 15 a write to SKIPPED_CHIRPS is presented 6 cycles before to 7 cycles after the place that meets that count, with the write's lag placed as in ``registers_err_clears_meet_events``. The reading assumes that the chirp is counted in the cycle its FIFO_OVERFLOW sets IRQ_STATUS.ERROR.
     - A write that acts in the cycle of the count or before it leaves SKIPPED_CHIRPS at 1, a later one at 0. A frame whose rise lands more than 2 cycles from the prediction is not counted, at least 10 must be, and one of them must meet the count in its cycle.
   * - ``registers_err_count_saturates``
     - The slave with SYNC_TIMEOUT 2, so an event every two ADC cycles, about 135,000 ADC cycles. ERR_COUNT[SYNC_TIMEOUT] is read every 12,288 ADC cycles until it reads 0xFFFF, four more times 1,000 ADC cycles apart, then cleared with a write and read 400 ADC cycles later.
     - The count follows the ADC cycles since RUN divided by 2 (within the start and read latencies) up to 0xFFFF, holds there with bits [31:16] at 0, and counts again from 0 after the clear. ERR_STATUS reads SYNC_TIMEOUT alone.
   * - ``registers_abort_before_first_ramp``
     - A master with IDLE 600 in every profile, dither on and FRAME_PERIOD 4,000 ADC cycles above the longest frame. ABORT is written 1, 2, 5, 97, 300 and 594 ADC cycles after a frame's start cycle (seen on ``sync_out``), each after one complete frame, and RUN is written once ABORT_BUSY reads 0.
     - ABORT is taken at least 4 ADC cycles before the first ramp start could come. The frame sends no ramp start and is not reported: IRQ_STATUS.FRAME_START stays clear, START_NUMBER, FRAME_STATUS, FRAME_NUMBER and ERR_COUNT[FRAME_ABORTED] keep their values. The first frame of the next run has the aborted frame's number in START_NUMBER and its first ramp start IDLE + d after its start cycle, with d the dither of that number. ERR_STATUS reads 0 at the end.

Formal properties
-----------------

Each property below is proved by SymbiYosys at small sizes and checked in simulation by a concurrent assertion in a bound checker of the full build. The proofs, their sizes and their assumptions are described in :doc:`verification` (Formal proofs).

.. list-table::
   :header-rows: 1

   * - Property
     - Proof
     - Concurrent assertions
     - Cases that run it
   * - A frame takes its buffer exactly when the buffer is free and the frame is not skipped, and the front end never writes a buffer that the back end holds.
     - ``ctg_seq_cube``, full proof
     - ``a_start_on_free``, ``a_free_taken``, ``a_writer_not_backend``
     - ``full_held_buffer_drop``, ``review_br3_release_during_doppler``, and every full-build case
   * - A buffer goes to the back end only in the cycle after its frame's last front-end write response, with BACKEND.ENABLE latched and no abort, and leaves it only with its frame's DETECTIONS or in an abort.
     - ``ctg_seq_cube``, full proof
     - ``a_writing_ends_by_rule``, ``a_backend_after_last_response``, ``a_backend_ends_by_rule``
     - ``review_br8_done_during_abort``, ``review_br11_abort_after_header``, ``backend_abort_mid_doppler``
   * - A buffer is kept for software only under CUBE_HOLD after a done frame or a back end, and leaves that hold only by CUBE_RELEASE or CUBE_HOLD cleared. An aborted frame frees its buffer and a core reset frees both.
     - ``ctg_seq_cube``, full proof
     - ``a_kept_by_hold``, ``a_kept_ends_by_rule``, ``a_aborted_frame_frees``, ``a_free_after_reset``
     - ``review_br3_early_release_kept_hold``, ``full_adc_reset_mid_frame``, ``review_abort_marker_backlog_*``
   * - Every owner event makes its change: a done frame goes to the back end or is kept or freed under CUBE_HOLD, a buffer leaving the back end likewise, DETECTIONS and CUBE_RELEASE free, and an abort empties the queue at once and ends with the back end empty.
     - ``ctg_seq_cube``, full proof
     - ``a_done_to_backend``, ``a_done_to_kept_or_free``, ``a_backend_release_to_owner``, ``a_detections_releases``, ``a_release_frees_kept``, ``a_abort_discards_queued``, ``a_abort_end_backend_empty``
     - ``review_br8_done_during_abort``, ``review_br3_release_during_doppler``, ``review_br10_queued_frame_keeps_geometry``, and every full-build case
   * - No corner-turn ring slot is written again before the feed has made all 16 Nc reads of its segment, no slot is read before its 2 Nc words are written, both banks read the same slot, and a Doppler phase that ends without an abort leaves no segment unread, so every fetched segment is read exactly once.
     - ``ctg_dfft_ring``, full proof
     - ``a_refill_after_reads``, ``a_read_after_fill``, ``a_all_read_at_end``
     - ``backend_size_s1_nc256``, ``backend_size_s12_nc16``, ``backend_abort_mid_doppler``, and every back-end case
   * - Every angle read is the one due (the detection at the head of the list order, its slot, plane, half and beat count), detections reach the correction in list order, and each slot the correction takes carries the mantissa and exponent that answer that detection's own reads.
     - ``ctg_aoa_fetch``, full proof
     - ``a_request_of_detection``, ``a_detections_in_order``, ``a_slot_of_detection``, ``a_beat_answers_request``
     - ``angle_random_s3_nc64_5x3``, ``angle_point_targets_s12``, ``angle_dr5_fetch_queue``, and every angle case
   * - The list header is written only after every record's write response and no record burst follows it, no beat is offered without its burst address, the done pulse (and so DETECTIONS) comes once, only after the header's response and never after an abort, and the writer is idle only with every addressed burst sent.
     - ``ctg_out_list``, full proof
     - ``a_header_after_records``, ``a_no_record_after_header``, ``a_beat_addressed``, ``a_done_after_header_answer``, ``a_no_done_after_abort``, ``a_idle_bursts_sent``, ``a_detections_after_done``
     - ``review_br2_list_queued_last_record_slverr``, ``review_br11_abort_after_header``, ``review_list_abort_second_burst_addressed``
   * - No write client has more than 64 bursts granted and not answered. The write-back and the list have at most 64 bursts taken at the port and not answered and take none at that count. A client's write-idle bit is high only with none of its bursts open at the slave or the port, bits 1 and 2 fall in the cycle after their client's transfer, and bit 3 stays high.
     - ``ctg_cube_counts``, full proof
     - ``a_granted_limit``, ``a_list_open_limit``, ``a_list_stop_at_limit``, ``a_wb_open_limit``, ``a_wb_stop_at_limit``, ``a_idle_nothing_at_slave``, ``a_wb_idle_nothing_open``, ``a_list_idle_nothing_open``, ``a_wb_idle_falls``, ``a_list_idle_falls``, ``a_angle_write_idle``
     - ``ports_write_responses_held_to_limit``, ``review_br1_last_write_back_queued``, and every full-build case

The crossing rules under ABORT and commit are asserted in simulation only, by the checkers of ctg_tmg (``a_abort_forgets_close``, ``a_abort_writes_nothing``, ``a_adopt_after_older_descriptors``), ctg_adc (``a_abort_forgets_owed``, ``a_abort_cut_silent``) and ctg_ifm (``a_flush_ends_empty``). They have no proof. Neither has the rule that each buffer keeps the settings of the frame that took it, which ``ctg_seq_cube_checker`` asserts in simulation (``a_settings_of_owner``, ``a_settings_steady``).

Cover points
------------

Each point is a cover property of a bound checker, listed with its case in ``dv/coverage/cover_points.tsv``, and ``make coverage`` fails when one was never hit.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Checker
     - Case
     - State reached
   * - ``c_fetch_during_acquisition``
     - ``ctg_cube_checker``
     - BR6
     - a Doppler fetch of one frame during the acquisition of the next
   * - ``c_reads_at_limit``
     - ``ctg_cube_checker``
     - DR5
     - the angle fetch queue with 16 reads outstanding
   * - ``c_list_held_by_slave``
     - ``ctg_cube_checker``
     - BR2
     - a list burst waiting while the slave holds a list address
   * - ``c_pause_in_doppler``
     - ``ctg_seq_checker``
     - BR7
     - BACKEND_PAUSE set in DOPPLER
   * - ``c_abort_in_backend``
     - ``ctg_seq_checker``
     - BR8 and BR11
     - ABORT while the back end runs
   * - ``c_cube_drop``
     - ``ctg_seq_checker``
     - BR3 and BR7
     - a frame dropped on a held buffer
   * - ``c_detections``
     - ``ctg_seq_checker``
     - latency target
     - the DETECTIONS interrupt

Sign-off
--------

A release needs the criteria below. The status column gives the last measurement of each, from the measured results and from :doc:`verification`.

.. list-table::
   :header-rows: 1

   * - Criterion
     - Status
   * - Coverage of 90 % of lines and branches in every unit, with the cover points of the cases above. The list's cover point is a list burst waiting behind a list address held by the slave (BR2). A list burst cannot wait behind write-back bursts, because the list starts after the last write-back response (BR1).
     - Met in ``make test coverage`` of the ``.ci/run`` of commit 5f4f5d6, every unit at 90 % or more, 98.5 % of lines and 98.4 % of branches overall, and 7 of 7 cover points.
   * - SymbiYosys proofs at small sizes of ordering, exclusive bank ownership, nothing lost or duplicated in the crossing FIFOs and the write buffer, and progress within a bound, each also as concurrent SVA run in Verilator.
     - Partly met. The 29 tasks of ``make formal``, the cube count proof among them, pass in the ``.ci/run`` of commit 5f4f5d6 (329 s with two jobs; see :doc:`verification`, Formal proofs). The asynchronous FIFO proof is bounded at 36 steps, the write buffer of ctg_cube has no proof of its own, and the crossing rules under ABORT and commit have none.
   * - The synthesized netlist passing one top-level test, and leaving reset with every control output known when started from X in Icarus.
     - Met for the head build on commits a639d21 and 04e819e (``make gate``). The full netlist of commit 89e4be2 was not simulated.
   * - Every block through ``make pnr`` with every net routed, no routing violation and no negative setup or hold slack at both corners.
     - Not met. ctg_bfp (commit 0a43f9e), ctg_out_list (commit 9cb57f5) and ctg_tmg (commit 33ddfaa) pass, and so do the fetch, peak and table parts of ctg_aoa at the unit's smallest size and the NCI and scale parts of ctg_dfft. ctg_out has no result in three attempts (commits d6bd583, 6e1a1e0 and 8f6c0b4). The other units and parts were not run (see :doc:`synthesis`, Units after routing).
