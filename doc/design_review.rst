Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, working concrete cases through it step by step. A second review of the plan followed. Each finding below was shown with a failing case and fixed in the plan or the specification. The last column names the test or run that covers it, or says plainly that the unit is not built yet.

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
     - ``make target3`` on the range output with each bin's own exponent (minimum 81.9 dB over 1,200 tones) and ``make sweep`` on the model (minimum 81.3 dB over 4,200 tones). Aligning the output to one block exponent had set a floor of 71.2 dB, so the range datapath now rounds each bin once from its own exponent (:doc:`fft`).
   * - DR5
     - high
     - N = R = 1,024, S = 1, Nc = 16, 16 vectors, 1,024 detections. A one-deep angle prefetch pays 150 ns per detection and misses the latency bound.
     - A fetch queue with up to 16 reads outstanding across detections.
     - ``angle_dr5_fetch_queue`` (164,992 cycles against a bound of 182,202)
   * - DR6
     - medium
     - S = 1, Nc = 256, R = 512. A corner-turn ring of one bin pair holds one segment and every pair waits for its fetch.
     - The ring is used whole as 3,072 / Nc segment slots with look-ahead across bin pairs.
     - ``backend_size_s1_nc256`` and the ctg_dfft unit suite (DOPPLER within 1.05 times its FFT cycles at S = 1, Nc = 256)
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
