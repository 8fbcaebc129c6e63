Test plan
=========

The tests that run today are listed with their results in :doc:`verification`, :doc:`verification_tests` and :doc:`verification_fft`. The back-end cases of this plan that the present release can run (DR1, DR7, DR8, the list header after the last record response, ties across the Doppler wrap, the list at M and M + 1, and the chapter example) are written and described in :doc:`verification_tests`. This note keeps the cases that still wait for a unit or a figure, so that they are written as soon as it exists. Each names the rule it checks.

Back end
--------

.. list-table::
   :header-rows: 1

   * - Case
     - Configuration and stimulus
     - Expected
   * - Angle after the write-back (DR1, second half)
     - Default sizes, M = 1, one target in bin pair 0, a long write stall on the last Doppler write-back.
     - The angle result equals the model. It waits for ctg_aoa, and the order part of DR1 runs today.
   * - Angle fetch queue (DR5)
     - N = R = 1,024, S = 1, Nc = 16, 16 steering vectors, 1,024 detections.
     - Latency within 1.1 x (Doppler FFT cycles + AoA MAC cycles) + 20,000 core cycles.
   * - Corner-turn look-ahead (DR6)
     - S = 1, Nc = 256, R = 512.
     - Latency within the same bound.
   * - Latency target
     - Reduced frame in CI, default frame with 1,024 detections in release, memory at 8 GB/s with 150 ns read latency.
     - Last ADC sample to the detection interrupt within the bound of target 4.

Review findings of the back end
-------------------------------

Each finding of the back-end review that can be seen at the ports has a top-level case in the CI set of the full build. The cases use a reduced frame, take the expected cube, map and lists from the bit-true model, and take the rest from the interface rules. BR5, BR9, BR13, BR15 and BR16 have no case here.

.. list-table::
   :header-rows: 1

   * - Finding
     - Case
     - Configuration and stimulus
     - Expected
   * - BR6
     - ``review_br6_stall_each_chirp_overlap``, ``review_br6_stall_random_overlap``, ``review_br6_stall_each_chirp_overlap_s2_nc32``, and outside CI ``review_br6_stall_each_chirp_overlap_s4_nc32``, ``review_br6_stall_each_chirp_overlap_s2_nc32_16gbs``, ``review_br6_stall_each_chirp_overlap_default``, ``review_br6_stall_random_overlap_default``
     - N = 512, D = 2, S = 1, Nc = 16 (also S = 2 and 4 with Nc = 32, and the default frame), two frames at the shortest period, so frame 0's DOPPLER runs during frame 1's acquisition. A 20 us stall of AW and W at every ramp start, or at a random point of each chirp period. Memory at 8 GB/s, and 16 GB/s in one case to tell a bandwidth limit from an ordering fault.
     - Every front-end byte in the memory log and every write-back byte equal to the model, each cube byte written once by each. RD maps and lists equal to the model, no CHIRP_OVERRUN or other error. The S = 2 and S = 4 cases with Nc = 32 and the default frame stalled at every ramp start failed until back-end reads were made to wait for a front-end write backlog, and pass on seeds 1 to 3 since.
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
     - ``angle_ar1_fetch_s12_one_vector``, and outside CI ``angle_ar1_fetch_s12_vector_sweep``
     - N = R = 128, S = 12, Nc = 32, both CFAR arms off, one steering vector (2 to 32 in the sweep), a lattice of peaks over noise that gives exactly 1,024 detections, memory at 8 GB/s and 150 ns.
     - Latency within the bound of target 4 and the list equal to the model. Both fail the bound at up to 8 vectors and are on the known-issue list.
   * - BR1
     - ``review_br1_last_write_back_queued``
     - S = 4, Nc = 16, R = 64. AW held low for 20,000 cycles once the second-to-last write-back burst is taken.
     - BE_STATUS.PHASE reads DOPPLER during the stall. No list write before the last write-back response, and the results equal the model.
   * - BR2
     - ``review_br2_list_queued_last_record_slverr``
     - A noisy scene with at least 17 detections. AW held low for 3,000 cycles after every list address, and SLVERR on the last record.
     - The header is issued after every record response and carries BAD. AXI_ERR_INFO names the list client. The cover point ``c_list_held_by_slave`` of the cube checker fires, which is a list address held by the slave while the next list burst waits in ctg_cube.
   * - BR3
     - ``review_br3_release_during_doppler``
     - CUBE_HOLD set, five frames, and reads slowed so that frame 0 stays in DOPPLER up to frame 4. CUBE_RELEASE of A, then CUBE_HOLD cleared, during that phase.
     - A stays held. Frames 2, 3 and 4 are dropped, every cube byte is written once by the front end, and both buffers are free after both back ends.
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

Sign-off
--------

* Coverage of 90 % of lines and branches with the cover points of the cases above. The list's cover point is a list burst waiting behind a list address held by the slave (BR2). A list burst cannot wait behind write-back bursts, because the list starts after the last write-back response (BR1).
* SymbiYosys proofs at small sizes of ordering, exclusive bank ownership, nothing lost or duplicated in the crossing FIFOs and the write buffer, and progress within a bound, each also as concurrent SVA run in Verilator.
* The synthesized netlist passing one top-level test, and leaving reset with every control output known when started from X in Icarus.
