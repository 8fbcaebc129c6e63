Top-level tests
===============

The top-level tests drive ``ctg_rsp_head`` and ``ctg_rsp_full`` through their ports only, with a plain C++ harness around the Verilated tops. Expected values come from the transaction model in ``dv/model`` and from the formulas of :doc:`interface`, never from the RTL. The harness lives in ``dv/harness`` and the test cases in ``dv/tests``.

Harness
-------

Time advances in ticks of 1 / 19.2 GHz, so both clocks have whole half-periods: ``core_clk`` is 50 ticks and ``adc_clk`` 384 ticks, which keeps their true ratio of 7.68. Each clock starts at a phase drawn from the test seed. A time-step scheduler moves to the next clock edge or timed event, and settles the model before every rising edge so that drivers see the handshakes as the edge will. Drivers run right after the edge they follow and set the inputs of the next cycle, which matches the cycle convention of :doc:`interface`.

Both resets are asserted at time zero as an edge, so asynchronous resets act before the first clock. Each can be asserted and released at any tick. Verilator starts from random state (``--x-initial unique`` and ``+verilator+rand+reset+2``), so the bound checkers are enabled only after four ADC cycles under reset. A failed assertion ends the test as a failure.

.. list-table::
   :header-rows: 1

   * - Part
     - What it does
   * - ``Sim``
     - scheduler, timed events, cycle counters of both clocks, cycle watchdog
   * - ``Device``
     - one Verilated top with its drivers and monitors, and its reset drivers
   * - ``AxiLiteMaster``
     - register reads, writes and polls, one access at a time, with random valid delays and ready gaps, or exact timing from a chosen core cycle
   * - ``AxilScript``
     - register-port stimulus timed to the core cycle, with its own queue for each of AW, W and AR, each transfer valid from a chosen cycle until taken, ``bready`` and ``rready`` from patterns, and the hold rule of B and R checked. The ``AxiLiteMaster`` stays passive while a script runs.
   * - ``MmicMonitor``
     - records every change of ``mmic_ramp_start``, ``mmic_tx_enable``, ``mmic_tx_phase``, ``mmic_adc_window`` and ``sync_out`` with its ADC cycle, and compares them cycle by cycle with the model's timeline
   * - ``AdcDriver``
     - drives ``time_ns`` (start value plus 20 ns per ADC cycle), ``sync_in`` and the 16 lanes from a source: a tone from the scene generator's tone mode, or targets, noise and interferers generated per chirp at each ramp start seen on the outputs
   * - ``StreamSink``
     - ``m_axis`` sink with random ``tready`` gaps, a stall of a chosen length when the first packet of each chirp is presented or at any chosen time (a stall that meets one in progress extends it), packet parsing and AXI4-Stream checks
   * - ``AxiMemory``
     - ``m_axi`` slave of the full build: sparse 4 KB pages with a write count per byte in total and per write ID, 8 GB/s shared by reads and writes (20.8 bytes per core cycle), 150 ns read latency with data in request order, write stalls, AR stalls, readies high only in every other cycle, write responses held per ID or address range, all write responses or all read data held for a time so that they leave in consecutive cycles, SLVERR and DECERR on write bursts (of one ID if chosen) and on read beats, a log of every burst with its address, data and response cycles, a log of every error response taken, and everything in flight dropped on a core reset
   * - AXI checks
     - INCR bursts, the fixed cache, protection, lock and QoS values, no 4 KB crossing, stable payloads until ready, ``wlast`` and strobes inside the transfer. Reads with ID 0, ``arsize`` 5, at most eight beats and at most 16 outstanding (the memory accepts up to 32, so an excess shows), ``rready`` high outside reset
   * - ``RdMonitor``
     - ``dv/harness/ctg_rd_cell_monitor.sv``, bound into ``ctg_cfar`` by port name, hands every cell transferred on ``dfft_cfar_cell`` to C++ through DPI. ``dv/tests/backend.mk`` compiles it into every full build (``CTG_RD_MONITOR``), and a test that needs it fails on a build without it.

Every test is a named function in one binary per build. A test passes when it ends without a failure and without a failed check. The cycle watchdog (50 million core cycles by default) and every wait with a time-out end a hung test as a failure.

Running
-------

The binaries build into ``build/harness`` with ``verilator --cc --exe --build --build-jobs JOBS --assert`` (``nproc`` jobs by default). They link the model library, which ``dv/unit/model`` builds into ``build/harness/model`` for them. Each test runs in its own process under a wall-clock limit of one hour (``TEST_TIMEOUT``), and the runner closes with one line of totals.

.. list-table::
   :header-rows: 1

   * - Command
     - Runs
   * - ``make -C dv/tests test``
     - the CI set on both builds
   * - ``make -C dv/tests long``
     - the default-frame runs
   * - ``make -C dv/tests target1``
     - event schedule over one default frame
   * - ``make -C dv/tests target2``
     - 20 us stream stall per chirp over one default frame
   * - ``make -C dv/tests target3``
     - range-FFT SQNR of a -6 dBFS tone at N = 1,024
   * - ``make -C dv/tests target4``
     - latency to the detection interrupt over one default frame with 1,024 detections
   * - ``build/harness/head/ctg_head_tests --test NAME --seed N``
     - one test, with ``--list`` for the names

``SEED`` selects the seed of a make run (1 by default). A test that fails stays in the set. These targets report every failure, and only ``make test`` excuses one that ``dv/tests/known_issues.txt`` lists with its build, seed and failure text (see :doc:`verification`, Known issues).

Test cases
----------

Unless noted, a test runs on the head build. The reduced frame has 4 slots of 16 chirps at N = 128 and D = 1, four profiles that change from slot to slot, and dither on. The small frame used for configuration tests has one slot of 16 chirps at N = 128 without dither, and its variants differ in the profile and transmitter of the slot.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``registers_reset_and_map``
     - reads after reset, writes with byte strobes, unmapped and other-build addresses, an invalid shadow set (both builds)
     - reset values, reserved bits, DECERR, CONFIG_REFUSED with no generation made
   * - ``schedule_dither_profiles``
     - reduced frame, three frames with FRAME_LIMIT
     - every MMIC edge on its cycle, dither per frame, first start within the bound after RUN, START_NUMBER and START_GEN, FRAME_TIME equal to ``time_ns`` at the first ramp, packet timestamps, silence after the last frame
   * - ``target1_default_frame``
     - default frame (12 slots of 64 chirps, N = 512, D = 2), four profiles, dither on
     - as above over one default frame
   * - ``dither_overrun``
     - FRAME_PERIOD equal to the length of a frame with the middle dither value
     - delayed starts as the model gives them, the frame ending exactly on the grid not delayed, FRAME_OVERRUN in FRAME_STATUS, packet flags and the error count
   * - ``dr9_overrun_every_frame``
     - FRAME_PERIOD of half a frame
     - ERR_COUNT grows by one per frame, ERR_STATUS and IRQ_STATUS clear on write 1 and set again, ``irq`` follows, a write clears ERR_COUNT
   * - ``apply_at_boundary_sweep``
     - a shadow write and APPLY timed to the core cycle, from 112 cycles before a frame boundary to 8 after it, every third offset (``apply_at_boundary_sweep_full`` takes every offset)
     - every frame matches one variant exactly, START_GEN, FRAME_STATUS and the stream name the generation of that variant, and a commit accepted 96 or more core cycles before a boundary is adopted there
   * - ``dr2_adc_reset_then_apply``
     - ADC reset in the first frame of a new generation, then APPLY
     - outputs inactive at the assertion, FRAME_ABORTED, STATUS, the next APPLY taken and run with frames from 0
   * - ``dr2_slave_timeout_then_master``
     - slave with SYNC_TIMEOUT 1,000 and no sync, then APPLY as master
     - three time-outs in 3,500 cycles, adoption at once, master schedule
   * - ``dr2_abort_then_apply``
     - ABORT in the access after APPLY
     - commit cancelled, GENERATION back to the engine's, no packet begun after the abort, the next APPLY adopted at once and run
   * - ``abort_meets_run_abort_and_adc_reset``
     - both builds: RUN | ABORT in mid-frame, a second ABORT while ABORT_BUSY reads 1, then ABORT followed by an ADC reset held until ABORT_BUSY falls, then ABORT written while the ADC reset is held
     - RUN reads 0 and no frame starts without a new RUN, each abort completes with the reset still held, FRAME_ABORTED counted once for each of the two frames and not for the idle engine, the next APPLY runs a frame from 0
   * - ``stream_abort_ends_two_frames``
     - a stream stall from mid-frame 0 for two frame periods, and ABORT after frame 1's first ramp start, so the core follows both frames
     - FRAME_STATUS not yet valid before the abort, ERR_COUNT[FRAME_ABORTED] 2 after it, the frame record ABORTED for frame 0 or 1, FRAME_ACTIVE clear
   * - ``run_clear_set_back_to_back``
     - both builds: FRAME_LIMIT 1 runs of the small frame, each restarted once RUNNING reads 0 by CTRL = 0 and CTRL = RUN with their responses 5 to 40 core cycles apart, and 5, 6 and 7 cycles eight more times each (60 rounds). Then the same pair 5 cycles apart in mid-frame, in an open run followed by APPLY of FRAME_LIMIT 3, and in a run of FRAME_LIMIT 3
     - every round starts a run, with ``sync_out`` within 8 ADC cycles of the RUN write response, FRAME_START and START_NUMBER of the next frame, an exact schedule and the packets or cube of the model. After a restart in mid-frame the frame completes and exactly three frames follow, then RUNNING reads 0
   * - ``abort_at_window_opening``
     - both builds: one slot of 16 chirps at N = 128 with IDLE about 500 and TX_LEAD equal to it, D of 1, 2 and 4 with ADC_START 3 and 4. ABORT is placed so that the engine stops 8 ADC cycles before to 3 after chirp 1's window opens, every offset with every setting, and RUN follows once ABORT_BUSY reads 0. One whole frame at the end
     - the stop seen on the MMIC outputs, the schedule exact up to it and nothing after it, chirp 0 of each aborted frame equal to the model and nothing of chirp 1 sent or written, FRAME_ABORTED for every frame and no other error, the whole frame equal to the model, no assertion of a bound checker
   * - ``status_running_steady_in_run``
     - both builds: two slots of 16 loops with IDLE 16 to 23, dither, FRAME_PERIOD the length of a frame with the middle dither of frames 0 to 4, FRAME_LIMIT 3 applied in frame 2, and STATUS read back to back through the run
     - the schedule, and RUNNING set in every read taken from the first ramp start to the last cycle of the last chirp
   * - ``dr3_core_reset_before_boundary``
     - core reset 0 to 5 ADC cycles before a frame boundary with an APPLY accepted two cycles before the reset
     - outputs inactive from three cycles after the reset, nothing runs with RUN alone, frame numbers and dither go on, then an exact schedule
   * - ``reset_adc_alone_mid_frame``
     - ADC reset in mid-frame, a read presented in the first core cycle after the release
     - as for DR2, and the stream of the next run equal to the model
   * - ``reset_core_alone_mid_frame``
     - core reset in mid-frame, a read presented in the first core cycle after the release
     - no VALID or READY while in reset and in the two cycles after, the read taken in the third cycle after the pin rises, register reset values, the stream of the next run equal to the model
   * - ``cascade_sync_and_dither``
     - two heads, master ``sync_out`` into slave ``sync_in``, the same seed, different transmitters and profiles
     - both schedules exact, slave two cycles after the master, the same dither, slave timestamps
   * - ``commit_waits_for_adoption``
     - slave waiting for sync, APPLY at a planned cycle and sync 0 to 12 ADC cycles later, a second APPLY in the frame
     - every frame one generation, as for the sweep
   * - ``stream_random_scenes``
     - random targets, noise and an interfering chirp, random decimation, DC mode, window, range selection, PACKET_PAIRS and taper, random ``tready`` gaps (``stream_random_scenes_second`` makes a second draw from the same seed)
     - every packet equal to the model, per-chirp checksums, FRAME_STATUS and IFM_HITS
   * - ``stream_stall_reduced``
     - 16 chirps of default size, 20 us ``tready`` stall when each chirp's first packet is presented
     - every packet equal to the model, one stall per chirp, no CHIRP_OVERRUN or FIFO_OVERFLOW
   * - ``target2_stream_stall``
     - as above over one default frame
     - as above
   * - ``target3_sqnr``
     - complex tone at -6 dBFS, N = 1,024, D = 1, window at unity and then Hann
     - packets equal to the model, and the SQNR figures below
   * - ``full_cube_writes``
     - full build, random scene over two frames (buffers A and B), random range selection
     - every model byte written exactly once with its value, nothing else written, per-chirp checksums, burst shapes and IDs
   * - ``full_write_stall``
     - full build, 16 chirps of default size, 20 us write-channel stall per chirp (``full_write_stall_default`` over one default frame)
     - as above, no error raised
   * - ``full_axi_error``
     - full build, SLVERR on a record of frame 0 and DECERR on an exponent of frame 1
     - AXI_ERROR, AXI_ERR_INFO, FRAME_STATUS.BAD, FRAME_DONE still raised, the rest of the cube written once
   * - ``full_held_buffer_drop``
     - full build, CUBE_HOLD set over five frames, both buffers released during the dropped frame
     - FRAME_DROPPED and its FRAME_STATUS, nothing of the dropped frame written, frames 3 and 4 written once
   * - ``full_adc_reset_mid_frame``
     - full build, ADC reset in mid-frame
     - FRAME_ABORTED and ABORTED in FRAME_STATUS, both buffers free afterwards, whole frames written once after a fresh APPLY
   * - ``stream_stall_random_reduced``
     - 16 chirps of default size, a 20 us ``tready`` stall at a random point of every chirp period, every fourth chirp's stall at the end of its period and the next one a few cycles after it ends (``target2_stream_stall_random`` over the default frame)
     - every packet equal to the model, one stall per chirp, joined stalls of about 40 us, no CHIRP_OVERRUN or FIFO_OVERFLOW
   * - ``full_write_stall_random``
     - full build, the same stall plan on the write channels (``full_write_stall_random_default`` over the default frame)
     - every cube byte written once and equal to the model, no error raised
   * - ``full_drop_pending_frame_restart``
     - full build, CUBE_HOLD over frames 0 and 1, frame 2 dropped, an ADC reset in the middle of frame 2, CUBE_HOLD cleared, then APPLY and frames 0 to 3 of a new run
     - only the first frame 2 dropped, every frame of the new run written once and equal to the model, frame 2 included
   * - ``full_dropped_frames_never_written``
     - full build, two slots of 16 loops at N = 128 with 48 bins, IDLE 16 to 23, no dither, back end and interference mitigation off, five frames barely apart. AW and W are held low from the middle of frame 1 until 6 to 7 us before frame 4's first ramp start, and CUBE_HOLD is set when they are released. A second run of seven frames holds them two frame periods longer, until 6 to 7 us before its last frame.
     - frames 3 and 4 (3 to 6 of the second run) dropped and counted, no front-end write into a buffer after the last frame that took it has ended, every front-end write inside one of the two cubes and answered, both buffers kept, and every chirp of frames 1 and 2 equal to the model as the walk of the crossing backlog (below) explains it
   * - ``full_core_reset_bursts``
     - full build, core reset while write responses are held back and bursts are outstanding
     - first access in the third cycle, inactive outputs, and whole frames written once after a fresh APPLY

Sample-path cases
-----------------

These cases drive the front end through its settings and its resets. Each compares every packet (head build) or every cube write (full build) with the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``frontend_decimation_counts``
     - decimation by 4, 1 and 2 in consecutive generations, with window offsets that differ per profile, four slots of 16 chirps at N = 128 (``frontend_decimation_counts_long`` over 12 slots of 64 chirps at N = 512, in ``make long``)
     - every chirp carries BIN_COUNT bins, and the stream equals the model
   * - ``frontend_decimation_tight_switch``
     - as above, with the D = 1 window 16 cycles after the last D = 4 window, which closes in its chirp's last cycle on the frame boundary
     - as above
   * - ``frontend_dc_removal``
     - five generations: the estimate, programmed offsets with saturation, the reserved mode, an estimate with DC_SHIFT 0 at D = 2 and a slow estimate
     - the stream equals the model, with the estimate carried from chirp to chirp and frame to frame and held while another mode runs
   * - ``frontend_ifm_blanking``
     - interfering chirps on chosen chirps and lanes, one at the window start and one at its end, a taper loaded through the table port, and a taper write inside a chirp
     - blanking, header flags, FRAME_STATUS.IFM_HIT and IFM_HITS of two frames as the model gives them, and the write inside a chirp refused
   * - ``frontend_blanked_chirp_bfp``
     - a chirp with every lane blanked and chirps with all-zero pins, next to a chirp with half its lanes blanked
     - records of zero mantissas with exponent 0 through the FFT and the encoder
   * - ``frontend_chirp_overrun``
     - chirps shorter than the range FFT needs at N = 1,024 (``frontend_chirp_overrun_long`` over four frames of 4 slots and 64 loops, in ``make long``)
     - chirps that find no free buffer half streamed as zeros with CHIRP_OVERRUN and counted, the other chirps bit-exact
   * - ``frontend_reset_adc_mid_chirp``
     - ADC reset while a window is open, a shadow write in the first core cycle after the release, then APPLY and a clean frame
     - the chirps before the reset delivered, the DC estimate restarted from zero, and the interference averages skipping the discarded chirp
   * - ``frontend_reset_core_in_fft``
     - core reset while a chirp is in the range FFT and no window is open, a write presented from the first cycle after the release, then APPLY and a clean frame
     - the DC estimate kept, the interference averages and the taper restarted
   * - ``frontend_range_window_table``
     - a Hann range window loaded and read back, a frame with WINDOW_EN set, and window accesses inside a transform
     - the frame equal to the model, the accesses inside a transform refused with SLVERR and CONFIG_REFUSED, and accepted once WINDOW_EN is clear
   * - ``size_switch_large_small_large``, ``size_switch_small_large_twice``
     - N from 1,024 to 128 while the last large chirp is in the range FFT and back while the last small chirp is, and from 128 to 1,024, down to 256 behind a busy transform and up to 1,024 again
     - the MMIC schedule, every packet equal to the model, CHIRP_OVERRUN exactly where the buffer rule of the range FFT predicts it, and no FIFO_OVERFLOW or FRAME_ABORTED
   * - ``frontend_full_decim2_cube``
     - full build, the decimation-2 frame and scene of ``frontend_decimation_counts``, two frames into buffers A and B
     - the MMIC schedule, every cube byte written once and equal to the model, the frame reports, and no error

Crossing backlog
----------------

Seven cases make the core fall behind the ADC side, so that chirps lose beats, find no free range-FFT buffer half or are skipped at the descriptor crossing, and compare every chirp that crossed with the model. They run with interference mitigation on (AVG_SHIFT 4, FACTOR 3, IFM_MIN 512, GUARD 2 and a four-entry taper) and an interfering chirp on every third or fifth chirp, so chirps after the backlog hit with the averages it left.

While the frames run, the harness reads FRAME_NUMBER, FRAME_STATUS, FRAME_CHIRPS, SKIPPED_CHIRPS and FRAME_NUMBER again, back to back, about 20 core cycles a round. Every frame end is seen with its FRAME_CHIRPS, and each rise of SKIPPED_CHIRPS is placed at the ramp start it follows, allowing 64 core cycles for the count to cross. Ramp starts are at least 1,300 core cycles apart in these cases. The head build groups packets by frame, loop, slot and timestamp. The full build takes a frame's front-end writes into its buffer from its start to the start of the next frame that takes the same buffer, and requires every byte of a delivered chirp to be written once and no byte outside them.

The skips must follow the crossing rules of :doc:`interface`: none, the whole frame, or a refused chirp and every later chirp of its frame, the refused chirp delivered as a closing chirp. A done frame delivers every chirp before the refused one. A dropped frame whose chirps crossed needs the other frame on its buffer still running at its start.

The model then walks the run in chirp order. The beats a chirp kept are not always visible at the ports. Compression can hide the samples next to the cut, a chirp that lost beats and also found no buffer half delivers zeros whatever K was, and the full build has no per-chirp flag. The walk therefore follows each lane apart as a set of running states (average and hit count) that explain what was delivered. For each chirp it tries the ways of crossing that the flags allow: whole, without a buffer half, with its beats lost from K on for K = 0 to N - 1, or both. The head build takes them from SAMPLES_LOST and NO_BUFFER in the packets. The full build takes any of them within the frame's FRAME_CHIRPS counts, and tries both flags together only when nothing else explains the frame. For a given K every lane must give the delivered mantissas at the delivered exponents from at least one of its states, and each exponent must be the smallest that fits. FRAME_STATUS and FRAME_CHIRPS of each frame and IFM_HITS of the last frame through the unit remove states that disagree. Hit counts are followed exactly in that last frame only, and elsewhere only whether a lane hit. The run passes when some set of states explains every chirp and every report. Because the lanes are followed apart, one set can pair lanes that came from different K of one chirp, which is weaker than a joint state. Where the sets stay large the walk stops at 200,000 states in a lane and fails.

We took two readings where the specification is silent. Chirps of a frame dropped on a held buffer pass interference mitigation, whole or after losing beats at any K, since they are dropped only at ctg_cube. Chirps that crossed and were not delivered, in such a frame or in a frame aborted by a reset, may raise FIFO_OVERFLOW and CHIRP_OVERRUN unseen, so those two counts are checked as a range there.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
     - Seed 1
     - Time (s)
   * - ``stream_stall_lost_beats``
     - head build, default chirps, one slot of 16 loops, two frames, one 300 us ``m_axis_tready`` stall from frame 0's second ramp
     - every chirp against the walk, both frames end, each FRAME_STATUS and FRAME_CHIRPS, IFM_HITS, CHIRP_OVERRUN, FIFO_OVERFLOW and SKIPPED_CHIRPS
     - 11 chirps flagged: 4 without a buffer half, 4 that lost beats (K 18, 14, and 0 to 3 twice) and 3 with both flags
     - 24
   * - ``review_overflow_frame_ends``
     - full build, as above with one 300 us stall of AW and W
     - as above, both buffers free afterwards
     - 7 chirps overran: 4 without a buffer half, 2 that lost beats, 1 with both flags
     - 81
   * - ``review_descriptor_fifo_full``
     - full build, N = 128, D = 1, one slot of 16 loops 3.4 us apart, ten frames 56 us apart, one 300 us write stall
     - as above, the crossing rules, skipped chirps not written, frames that start a frame period after the stall clean
     - frame 1 refused at chirp 13 and closed, frames 2 to 5 skipped whole and dropped, 67 chirps skipped, 10 chirps overran
     - 79
   * - ``stream_descriptor_fifo_full``
     - head build, N = 128, D = 1, one slot of 16 loops 3.4 us apart, ten frames 56 us apart, one 300 us ``m_axis_tready`` stall from frame 0's second ramp
     - as above, the crossing rules, no packet for a skipped chirp, frames that start a frame period after the stall clean
     - frame 1 refused at chirp 4 and closed, frames 2 to 5 skipped whole and dropped, 76 chirps skipped, 10 chirps flagged
     - 5
   * - ``stream_descriptor_fifo_full_frame_aborted``
     - head build, as above with a 120 us stall from frame 0's twelfth ramp
     - as above, and a frame still waiting for its last chirp ends aborted within a read round of the start of the frame two numbers later, its remaining chirps still sent. FRAME_CHIRPS of that frame counts the chirps whose last packet left before its end.
     - frame 1 aborted at frame 3's start with 3 chirps counted, its chirps 7 to 12 and the closing chirp sent after that, frame 2 skipped whole
     - 7
   * - ``review_descriptor_fifo_full_adc_reset``
     - as above with ``adc_rst_n`` alone low for about 40 ADC cycles 150 us into the stall, APPLY and FRAME_LIMIT 3 written during it, then APPLY of two frames once the stall has drained
     - SKIPPED_CHIRPS in the first core cycle after the release as before the reset, frames open at the reset aborted unless their last chirp was delivered, the walk across the reset, the last two frames clean with an exact schedule
     - frame 1 aborted with 7 chirps delivered, the three frames of the run under the stall dropped, 15 chirps skipped before the reset and 42 after
     - 35
   * - ``review_descriptor_fifo_full_core_reset``
     - as above with ``core_rst_n`` alone low for about 8 ADC cycles, a read of SKIPPED_CHIRPS in the first core cycle after the pin rises, then APPLY of two frames once the stall has ended
     - the read taken in the third cycle and returning 0, FRAME_CHIRPS, FRAME_STATUS and ERR_COUNT at 0, no write before the APPLY, generation 1, frame numbers going on, the two frames clean
     - the read taken in cycle 3 with 0, 15 chirps skipped before the reset
     - 27

The seven cases passed at seeds 1, 2 and 3 on the RTL of commits dba7d14 and 6a83363, three at a time on a shared machine, which the times above come from. They passed again at seed 1 on commit dea53a8. Before the crossing rules, ``review_descriptor_fifo_full`` failed with the descriptors and chirps paired four apart, and the two lost-beat cases ran with interference mitigation off, because the model carried the whole chirp's update of the running average.

Eight further cases write ABORT over such a backlog, in both builds. A 300 us stall of the stream port (head) or of the write channels (full) from frame 0's second ramp makes chirps lose their first beat and wait for a marker while their descriptors sit in the crossing. ABORT is written 150 us into the stall (``*_in_stall``) or within 256 core cycles of its end (``*_after_stall``), and RUN with APPLY in the next access. The first run must end as the abort rules of :doc:`interface` say, and every chirp of the next run must equal the model, with none paired with a late marker of the old run. The ``*_ifm_off`` variants run with interference mitigation off, so the new run's chirps are compared without the running averages that the abort left. The cases are ``review_abort_marker_backlog_in_stall``, ``review_abort_marker_backlog_after_stall`` and their ``_ifm_off`` variants in the full build, and the four ``stream_abort_marker_backlog_*`` cases in the head build, all in the CI set. The cases that abort as soon as a marker is owed and that commit over the backlog are in :doc:`test_plan` (Crossing rules under ABORT and commit). The eight cases above and these four passed at seed 1 on commit dea53a8, 4 to 160 s each with three at a time.

Back-end cases
--------------

The back-end cases run on the full build with BACKEND.ENABLE set. Each frame is compared with the model in three places: every record and exponent byte of the write-back, which must also be the second write of that byte after exactly one by the front end (write IDs 0 and 1); every cell of the RD map as it enters ctg_cfar, in scan order with its row, bin and flags; and the list header and records in memory, each byte written once by the list client (ID 2), with LIST_FRAME, LIST_COUNT and LIST_OVERWRITES. The memory log then gives the order checks: no mantissa segment read after its write-back began, every mantissa beat read, no list write issued before the last write-back response of the frame, and the header issued after the last record response.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``backend_registers_and_tables``
     - reset values, ten invalid back-end settings at APPLY, tables 2 and 3 idle and during DOPPLER
     - reset values, CONFIG_REFUSED and no generation, SLVERR past the last entry and during DOPPLER with INDEX unmoved
   * - ``backend_size_s1_nc256``, ``backend_size_s12_nc16``, ``backend_size_n1024``
     - random scene, one frame at S = 1 with Nc = 256, S = 12 with Nc = 16 (both N = 128) and N = R = 1,024, random range selection, Doppler window, DOPPLER_SHIFT and NCI_SHIFT (``backend_size_default`` at the default frame)
     - write-back, RD map, list and order as above
   * - ``backend_cfar_arm_modes``, ``backend_cfar_os_ranks``, ``backend_cfar_limits``
     - one frame per setting: CA, GO and SO on each arm alone and together, OS with k from 1 to 24, Gr + Tr and Gd + Td at 16, random weights, M of 1, 2, 7 and 1,024, random scales
     - as above, record for record
   * - ``backend_chapter_example``
     - the 77 GHz example of the reference chapter (see below), one slot of 256 chirps
     - exactly three detections at the range and Doppler bins computed from the physics, and the list equal to the model
   * - ``backend_list_fill_at_m``
     - a still scene without noise, run with M = 1,024, then M = n (the detections found) and M = n - 1
     - the list full at M without LIST_OVERFLOW, then the farthest entry dropped, one overwrite in the header and LIST_OVERFLOW counted once
   * - ``backend_doppler_wrap_and_edges``
     - two strong targets at Doppler bins Nc - 1 and 0 of one row with NCI_SHIFT 8, so that both cells saturate while the BFP error floor stays under the Doppler arm's threshold, a weak target half a bin below bin 0, targets on the first and last rows
     - both cells saturated in the model, one detection at bin 0 and none at Nc - 1, one detection of the straddling target at bin Nc - 1 or 0, the dropped-side flags on the edge rows
   * - ``backend_list_record_slverr``
     - SLVERR on the last record write of the second frame, its response held 4,000 cycles
     - header issued after that response with BAD set, the DETECTIONS interrupt after the header's response, AXI_ERR_INFO naming the list client
   * - ``backend_read_decerr``
     - DECERR on one read beat of the first segment
     - the phase and the list complete, BAD in the header, AXI_ERR_INFO naming the Doppler client with DECERR, the buffer released. The beat's data is not specified at the ports, so the write-back and the map are not compared.
   * - ``backend_core_reset_mid_list``, ``backend_adc_reset_mid_list``
     - each reset alone in the LIST phase with list responses held back, an access in the first cycle after the release
     - core reset: the access taken in the third cycle, BE_STATUS and CUBE_STATUS 0, then a fresh run equal to the model. ADC reset: the list of the frame in the back end written whole and equal to the model
   * - ``backend_abort_mid_doppler``
     - ABORT a few thousand cycles into DOPPLER, then a table 2 read while the abort drains
     - the table read refused whenever BE_STATUS still reads DOPPLER after it, with ABORT_BUSY set, nothing outstanding when CTRL.ABORT clears, no traffic after it, no header and no DETECTIONS, both buffers free, then a fresh run equal to the model
   * - ``backend_dr1_last_write_back_stall``
     - one target in bin pair 0, M = 1, every write-back response of pair 0 held for 20 us
     - the order checks above, and DOPPLER_CYCLES longer than the hold
   * - ``backend_dr7_back_to_back_pairs``
     - S = 1, Nc = 256, R = 40, Gr = 4 and Tr = 12
     - as above
   * - ``backend_dr8_strong_target_hann``
     - a target at -1 dBFS, Nc = 64, Hann Doppler window, DOPPLER_SHIFT = LOG2_CHIRPS + 1
     - as above, and the target listed by the model at its range bin and Doppler bin 6 (0.1 cycle per loop). With DOPPLER_SHIFT 0 the model's peak clips and the detections move to bins 32 and 45, which is the failure DR8 describes.
   * - ``angle_empty_list_after_detections``
     - S of 1 or 2, Nc = 16, 8 bins, AOA on with a 2 x 2 grid of random steering vectors, reads answered after 30 cycles. Four generations of one frame each: both CFAR arms off, then both on with CFAR_SCALE 0xFFFFFFFF so the list is empty, then both off again, then both off with AOA_CTRL.ENABLE clear.
     - write-back, RD map and list equal to the model. After the last write-back response S + ceil(S / 2) read beats per detection with angles on and none otherwise, counted up to 30,000 cycles after DETECTIONS. No read outside the frame's cube, BE_STATUS idle, no AXI_ERROR. The order checks are not run, because the angle fetch reads segments after their write-back.
   * - ``angle_abort_in_phase_then_frame``
     - S = 2, Nc = 16, 8 bins, both CFAR arms off, AOA on with a 2 x 2 grid, reads answered after 58 cycles. ABORT is written 0 to 200 cycles after BE_STATUS first reads AOA, and a frame of a new generation follows with no reset, three times.
     - after each abort no DETECTIONS, nothing outstanding, BE_STATUS idle and CUBE_STATUS 0, then the next frame's write-back, RD map and list, angle fields included, equal to the model. The order checks are not run, as above.

The chapter example takes from "Automotive Radar", section 20.3, the three targets at 30 m with Doppler shifts of 18.5, 11.4 and -2.8 kHz and the ramp of 500 MHz in 0.5 ms, and from section 20.9 the 51.2 us of sampling per pulse, the 5 us gap and the 256 pulses. Our choices are one slot, N = 1,024 complex samples at 25 Msps (D = 2) and Hann windows on both axes. The range bin is the nearest to (beat + Doppler shift) / (25 MHz / 1,024), because the Doppler shift lies in each chirp's spectrum as well, and the Doppler bin is the nearest to the phase step per chirp period times 256, modulo 256.

Targets
-------

Target 1 is measured by ``target1_default_frame``. The monitor compares every cycle of the run with the model's timeline, counts a deviation at every edge of one side that the other side does not have, and prints the table per signal. The frame timestamp is read from FRAME_TIME when FRAME_DONE is raised and compared with ``time_ns`` in the cycle of the frame's first ramp start.

Target 2 is measured by ``target2_stream_stall`` on the head build's stream: every packet of the default frame equals the model byte for byte, so no sample is lost or duplicated. On the full build's AXI write channels ``full_write_stall_default`` (``make long``) stalls the writes for 20 us once per chirp and requires every cube byte to be written once and equal to the model.

Target 3 is measured on the FFT core's own output by ``make target3`` (see :doc:`verification_fft`, Tone SQNR) and at the top level by ``target3_sqnr``. ``dv/tests/sqnr.py`` computes the float64 DFT of the same 16-bit FFT input (the decimated samples, windowed with the table entries as the RTL does) and prints the SQNR at the model's 18-bit FFT output, at the model's 16-bit cube samples and at the stream samples of the RTL. The 18-bit output is not visible at the ports, so the 72 dB target is checked on the model's figure, and the RTL is tied to it by the stream being equal to the model. At the ports the RTL can only show the cube after compression:

* the 16-bit cube scale rounds the DFT to integers after RANGE_SHIFT, which limits a -6 dBFS tone at N = 1,024 to about 62 dB at the shift that cannot saturate (10)
* the 8-bit BFP mantissa limits the decoded stream to about 49 dB, set by the group that holds the peak
* groups with exponent 0 carry the cube samples exactly, so the error of those bins, taken as the error density of every bin, gives the cube figure from the RTL stream

Target 4 is measured by ``angle_target4_default`` (``make target4``) and, on a reduced frame in CI, by ``angle_target4_reduced``. Both are described with their figures in :doc:`verification` (Latency).

Results
-------

Each test ran in its own process, and each row names the commit it ran on. Rows without a later commit are from commit 1974fa8, where the harness and its first cases were added, and are far older than this tree. The current figures of the four targets are in the README with their commits.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - the CI set of both builds (136 cases) in ``make test`` of the ``.ci/run`` of commit 89d9caa, seed 1
     - all pass, with no known issue
   * - ``make -C dv/tests test``, seeds 1, 2 and 3, at 1974fa8
     - all tests of both builds pass
   * - CI set of the head build, seed 4, at 1974fa8
     - all pass
   * - ``target1_default_frame``, seed 1, at 1974fa8
     - 1,536 edges of each MMIC output and 2 of ``sync_out`` over one default frame, 0 deviations, and FRAME_TIME equal to ``time_ns`` at the first ramp (88 s). Again 0 deviations over 1,536 edges of each at 040747c, at 720f706 (131 s, with FRAME_TIME equal to ``time_ns``), at 04e819e (202 s with a load of about 20 on eight cores, FRAME_TIME equal to ``time_ns``), and at dea53a8 (186 s).
   * - ``target2_stream_stall``, seed 1, at 1974fa8
     - 768 chirps with 768 stalls of 20 us, every packet equal to the model, no CHIRP_OVERRUN (82 s). Again 768 of 768 chirps equal to the model at 040747c, at 720f706 with 768 stalls of 7,680 core cycles (136 s), at 04e819e with the same stalls (191 s with a load of about 20 on eight cores), and at dea53a8 (167 s with a load of about 15).
   * - ``stream_stall_random_reduced``, ``full_write_stall_random``, ``full_drop_pending_frame_restart``, seed 1, at commit 436f182 (range FFT with its per-bin rounding in both model and RTL, cube path before the back end)
     - all pass, with 16 stalls per run and 4 joined pairs, the longest joined stall 52.7 us (stream) and 59.6 us (writes). The same three passed at b464bd4.
   * - ``target2_stream_stall_random``, ``full_write_stall_random_default``, seed 1, same tree
     - both pass: 768 of 768 chirps equal to the model with 192 joined pairs (longest 79.0 us), and 12,779,520 cube bytes written once and equal to the model (longest 79.4 us), in 108 s and 119 s. Both pass again at c81a01f, with the cube unit's 64 KB write buffer, at 89e4be2 (longest joined stall 79.0 us in both), at 8f6c0b4 (79.0 us in both, 132 s and 510 s with a load of about 20 on eight cores), at 720f706 (79.0 us in both, 88 s and 416 s), at 04e819e (79.0 us in both, 185 s and 778 s with a load of about 20), and at dea53a8 (79.0 us in both, 159 s and 658 s with a load of about 15).
   * - the 17 back-end cases of the CI set, seeds 1, 2 and 3, at c81a01f (the back end as first wired in ba4e7e6 and the commits after it)
     - all pass, 3 to 28 s each with other jobs on the machine. Seed 1 at the three sizes: RD maps equal to the model over 16,384, 16,384 and 3,072 cells, write-back bytes equal and written once by each of the front end and the write-back, lists of 806, 2 and 1,024 entries (1,237 found, 213 overwritten, LIST_OVERFLOW counted once) equal record for record
   * - ``backend_size_default``, seed 1, same tree
     - passes (176 s): 12,779,520 write-back bytes, 32,768 RD cells and a list of 10 equal to the model, every mantissa segment read before its write-back
   * - ``backend_chapter_example``, seed 1, at b73c5eb
     - passes (481 s): exactly three detections, at range and Doppler bins (8, 216), (9, 10) and (9, 164) as computed from the physics, and equal to the model. The same again at 8f6c0b4, at 04e819e (784 s with a load of 24 to 30 on eight cores) and at dea53a8 (516 s)
   * - ``full_write_stall_random``, ``full_drop_pending_frame_restart`` and the other full-build front-end cases, with ``stream_stall_random_reduced`` on the head build, seed 1, at b73c5eb
     - all pass, the drop case with the cube unit that matches drops by generation
   * - ``full_write_stall_default``, seed 1, at 1974fa8
     - every cube byte of the default frame written once and equal to the model under a 20 us write stall per chirp (110 s). The same again at 89e4be2, at 8f6c0b4 with 768 stalls (472 s with a load of about 20 on eight cores), at 720f706 with 768 of 768 per-chirp checksums (472 s), at 04e819e with 768 stalls and 768 of 768 checksums (757 s with a load of about 20), and at dea53a8 (631 s with a load of about 15).
   * - ``apply_at_boundary_sweep_full``, seed 1, at 1974fa8
     - every frame one generation at every offset. Commits accepted 60 or more core cycles before the boundary were adopted there, closer ones at the next boundary (79 s)
   * - the nine memory-port cases of :doc:`test_plan` (Memory and register ports), seeds 1, 2 and 3, on the RTL of e9b7753
     - all pass, 7 to 29 s each with other jobs on the machine. At seed 1 the longest runs in consecutive cycles were 601 R beats and 162 B handshakes, AW and W were held low 25 times for 116,276 cycles and AR 24 times for 120,470 cycles, and each error case gave exactly its two planned error responses
   * - ``ports_random_handshakes_s12_nc16``, seeds 1, 2 and 3, and ``ports_random_handshakes_default``, seed 1, on the RTL of 0367071
     - all pass, in 61 to 78 s and in 619 s. The default-frame run compared 12,779,520 write-back bytes and 32,768 RD cells of each of its two frames with the model, over 5,709 draws of the channel behaviour at 8.8 GB/s
   * - ``ports_angle_fetch_read_errors``, ``ports_angle_fetch_burst_errors`` and ``ports_angle_fetch_last_beat_error``, seeds 1, 2 and 3, on the RTL of 8f6c0b4
     - all pass, 43 to 105 s each with other jobs on the machine. At seed 1 frame 0 listed 5 detections in each case, read with 4, 6 and 5 requests a detection (S = 2 at Nc = 64, S = 5 at Nc = 16 with one exponent request of 3 beats, S = 4 at Nc = 32 with one of 4 beats). Each detection given a failed beat (2, 2 and 1) had angle fields in the model that the zeros change, the list matched the model with the beats taken as zero, and ``irq`` rose 5 cycles after the first failed beat
   * - ``ports_write_responses_held_to_limit`` and ``ports_doppler_fetch_errors_zeroed``, seeds 1, 2 and 3, on the RTL of 8f6c0b4
     - all pass, 100 to 125 s and 89 to 112 s with other jobs on the machine. With every write response held, at most 64, 50 and 60 bursts were taken and not answered for the front end, the write-back and the list at each seed, with 128 releases at an ID with 64 open, 458 after 500 cycles without a write address, and 180 to 207 list bursts over the two frames. In the Doppler case each failed beat changed 32 or 33 of frame 1's 2,048 write-back records and exponent bytes in the model, and the write-back, map and list matched that model
   * - the 14 memory-port cases of the CI set, seed 1, on the RTL of 60d0c05 and of 936cca0 (cube port stages, write-back grants up to 48 open bursts), the three angle-fetch error cases and ``ports_random_handshakes_angles`` also on 6f22ef3 (angle fetch credit loop), and the seven register-port cases with ``registers_reset_and_map`` on the head build at 60d0c05
     - all pass, 27 to 129 s each for the memory port with other jobs on the machine. On 936cca0 the held write responses reached 64, 48 and 60 open bursts for the front end, the write-back and the list
   * - ``ports_random_handshakes_default``, seeds 2 to 5, on the RTL of 8f6c0b4, one seed at a time with other jobs on the machine
     - seeds 2 and 4 pass, in 1,164 s and 2,540 s. Seeds 3 and 5 fail, in 1,663 s and 909 s, with 5 and 1 chirps counted as CHIRP_OVERRUN, so the frames that hold them differ from the model of clean chirps (see the known issues). At seed 3 a run with a passive port probe and the same draws showed W refused in every cycle for 31 us in one stretch and for about 62 us of 91 us before the first such chirp, at a chirp every 11.1 us. Seed 2 writes the same log line for line before and after the set-up helpers of the memory-port cases
   * - ``ports_random_handshakes_default`` as bounded since (default frame's data rate, write channels kept to one 20 us window inside each chirp period, see :doc:`test_plan`), seeds 1 to 5, on the RTL of e43d619, three seeds at a time with other jobs on the machine
     - all pass, in 2,133 to 2,138 s (seeds 1 to 3) and 1,483 and 1,511 s (seeds 4 and 5). Each run compared 12,779,520 write-back bytes and 32,768 RD cells of each of its two frames with the model, and lists of 1 to 31 records, with no error counted, over 1,536 write windows and 9,593 to 9,675 draws of the channel behaviour at 8.8 to 39.2 GB/s. A passive probe of the port saw W refused for at most 7,597 cycles in a row (seed 1, 19.8 us) and for at most 8,202 cycles within one chirp period. Outside its window the testbench memory refuses W only for its bandwidth and its beat queue, which make up the cycles beyond 7,680. The runs before, at D = 1 with unbounded draws, were outside the promise of :doc:`interface` (Cube writes), so their overruns at seeds 3 and 5 on 8f6c0b4 do not point at the RTL. Seed 1 of ``ports_random_handshakes``, ``ports_random_handshakes_angles`` and ``ports_readies_low_long`` writes the same log line for line before and after the bound, apart from the run time, and the 14 memory-port cases of the CI set pass at seed 1 with it, on the RTL of e43d619 and again on that of 3297e21. Seeds 1, 2 and 3 pass again on the RTL of 3297e21, in 1,242 to 1,352 s, and write the same logs as on e43d619 apart from the run time
   * - the seven register-port cases of :doc:`test_plan` (Memory and register ports), seeds 1, 2 and 3, on both builds at the RTL of e9b7753
     - all pass in under 1 s each. The port took AW and W each on its own, whichever came first, gave the response 4 cycles after the later of the two, took the next access only once the previous response was taken, and held a read presented between the AW and W of a write until that write was answered, so the read returned the new value
   * - the 46 CI cases that touch the ports of ctg_cube and ctg_seq (``registers_*``, ``full_write_stall*``, ``ports_*``, the cases with ``error`` or ``abort`` in their names), 31 of the full build and 15 of the head build, seed 1, at 78b3ee6, at fbee5e0 and at f204925, whose cube port registers the read beat and the write response
     - all pass on the three commits
   * - the CI set of both builds (141 cases, 93 of the full build and 48 of the head build), seed 2, on 04e819e, each case in its own ``dv/tests/run_tests.sh`` call, three at a time, longest first, with other jobs on the machine
     - all pass, in 2,078 s of wall time (up to 1,233 s a case, ``full_peak_beat_rate_write_stall``). The seven back-end cases that run the float check of their frames failed at first because our runner did not set ``CTG_PY_DIR``, which only ``dv/tests/backend.mk`` exports, and they passed when run again with it (105 s)
   * - the CI set, seed 3, on 04e819e, the same way
     - all pass, in 1,641 s
   * - the four ``review_abort_marker_backlog_*`` and three ``backend_cfar_*`` cases, seeds 1 and 4 to 20, on 04e819e (seeds 2 and 3 in the rows above)
     - 125 of 126 runs pass, in 2,137 s, and no assertion of a bound checker fired at any of the 20 seeds. ``backend_cfar_limits`` fails at seed 8 in the float check alone (see the known issues), again when run alone. The write-back, RD map and list of its five frames equal the model, but in frame 3 one map cell near 2\ :sup:`24` - 1 leaves 48 decisions (2.21 %) out of the float comparison, above the check's 1 % limit
   * - the other 65 CI cases with random stimulus (names with random, abort, backlog, ``review_``, ``backend_`` or ``ports_``), 53 of the full build and 12 of the head build, seeds 4 to 8, on 04e819e, the same way
     - 324 of 325 runs pass, in 378, 663, 654, 370 and 371 s for the five seeds. ``backend_size_s12_nc16`` fails at seed 4 in the float check alone (see the known issues), again when run alone. The write-back, RD map and list equal the model, but 15 map cells at 2\ :sup:`24` - 1 and one near it leave 33 decisions (1.61 %) out of the float comparison. Seeds 9 and 10 were not run for lack of time
   * - ``backend_cfar_limits`` at seed 8 and ``backend_size_s12_nc16`` at seed 4 on b249dcd, whose RTL differs from 04e819e
     - both fail as on 04e819e, with the same write-back, RD map and list equal to the model and the same decisions left out of the float check
   * - ``full_dropped_frames_never_written`` and ``angle_empty_list_after_detections`` at seeds 1, 2 and 3, ``angle_abort_in_phase_then_frame`` at seeds 1 to 6, on the RTL of b3e5170, three at a time
     - all fail, in 22 to 27 s, 7 to 14 s and 4 to 12 s. The failures are described in :doc:`test_plan` (Dropped frames, empty lists and aborts in AOA).
   * - ``run_clear_set_back_to_back``, ``abort_at_window_opening`` and ``status_running_steady_in_run``, seeds 1, 2 and 3, both builds, on the RTL of 61a94a7 and of 07e9962, three at a time with other jobs on the machine
     - On 61a94a7 ``run_clear_set_back_to_back`` passes in 25 to 37 s (head) and 106 to 129 s (full). Every frame starts 3 or 4 ADC cycles after the RUN write response, and both restarts in mid-frame start their three frames where the old grid puts them. ``abort_at_window_opening`` fails at every seed of both builds, because ``a_abort_cut_silent`` of the ctg_adc checker fires in the first round whose stop comes one ADC cycle after chirp 1's window opened. Without the checkers the head build passes at the three seeds in 4.8 s, with each of the 72 pairs of setting and offset met in its own round and the stop 3 ADC cycles after the write response. ``status_running_steady_in_run`` passes in 5 to 7 s and 19 to 21 s. On 07e9962 ``run_clear_set_back_to_back`` fails at every seed of both builds, with 3 to 9 of its 60 rounds starting no run, ``abort_at_window_opening`` fails as on 61a94a7, and ``status_running_steady_in_run`` passes
   * - ``angle_empty_list_after_detections`` and ``angle_abort_in_phase_then_frame`` at seeds 1 to 3 on 090ecfa, ``full_dropped_frames_never_written`` and ``run_clear_set_back_to_back`` (both builds) at seeds 1 to 3 on 2dccc00, ``abort_at_window_opening`` and ``status_running_steady_in_run`` (both builds) at seeds 1 to 3 on 429f7cf
     - all pass, and every one of them passes at seed 1 in the ``.ci/run`` of cf7b66f
   * - ``target3_sqnr``, seed 1, at b73c5eb, 8f6c0b4, 720f706, 04e819e and dea53a8
     - see below

Target 3, tone at 2.154 MHz and -6 dBFS, RANGE_SHIFT 10, 16 chirps of 16 lanes each, run at b73c5eb with the range FFT that keeps each bin's exponent, and again at 8f6c0b4, 720f706, 04e819e and dea53a8 with the same figures to the first decimal:

.. list-table::
   :header-rows: 1

   * - Output
     - Unity (dB)
     - Hann (dB)
   * - model, 18-bit FFT output with each bin's exponent
     - 86.0
     - 81.4
   * - model, 16-bit cube samples
     - 62.0
     - 71.8
   * - RTL stream, BFP decoded
     - 49.3
     - 48.2
   * - RTL stream, groups with exponent 0 (97.4 % and 99.6 % of groups)
     - 62.0
     - 72.3

The RTL stream equals the model's packets for every chirp of both runs, and its exactly coded bins give the model's cube figure. The Hann cube figure is the higher one because the window's far sidelobes fall below half an LSB, so most bins round to zero with an error well under the rounding step.
