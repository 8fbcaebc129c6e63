REVIEW_FULL_TESTS := \
	review_br6_stall_each_chirp_overlap \
	review_br6_stall_random_overlap \
	review_br6_stall_each_chirp_overlap_s2_nc32 \
	review_overflow_frame_ends \
	review_descriptor_fifo_full \
	review_descriptor_fifo_full_adc_reset \
	review_descriptor_fifo_full_core_reset \
	review_br1_last_write_back_queued \
	review_br2_list_queued_last_record_slverr \
	review_br3_release_during_doppler \
	review_br3_early_release_kept_hold \
	review_br4_write_and_read_error_same_cycle \
	review_br7_pause_new_tables_and_size \
	review_br7_long_pause_drops \
	review_br8_done_during_abort \
	review_br10_queued_frame_keeps_geometry \
	review_br11_abort_after_header \
	review_abort_marker_backlog_in_stall \
	review_abort_marker_backlog_after_stall \
	review_abort_marker_backlog_in_stall_ifm_off \
	review_abort_marker_backlog_after_stall_ifm_off

# Write stalls with DOPPLER overlapping acquisition at larger sizes
REVIEW_LONG_TESTS := \
	review_br6_stall_each_chirp_overlap_s4_nc32 \
	review_br6_stall_each_chirp_overlap_s2_nc32_16gbs \
	review_br6_stall_each_chirp_overlap_s2_nc32_write_first \
	review_br6_stall_each_chirp_overlap_default \
	review_br6_stall_random_overlap_default

# ABORT over a backlog of chirps owed a marker, head build
REVIEW_HEAD_TESTS := \
	stream_abort_marker_backlog_in_stall \
	stream_abort_marker_backlog_after_stall \
	stream_abort_marker_backlog_in_stall_ifm_off \
	stream_abort_marker_backlog_after_stall_ifm_off

# ABORT as soon as markers are owed, and a commit over descriptors of the old
# generation, both builds
REVIEW_FULL_TESTS += \
	review_abort_owed_marker_then_run \
	review_commit_over_descriptor_backlog
REVIEW_HEAD_TESTS += \
	stream_abort_owed_marker_then_run \
	stream_commit_over_descriptor_backlog

# Peak beat rate with and without an output stall, frame reports over three
# generations of one run, interrupt clears and buffer releases against the
# events they meet, ABORT with Doppler reads in flight, and a full list with
# angle fields
REVIEW_FULL_TESTS += \
	full_peak_beat_rate \
	full_peak_beat_rate_write_stall \
	full_frame_reports_across_generations \
	full_irq_clears_meet_events \
	full_cube_releases_meet_ends \
	full_abort_with_doppler_reads_in_flight \
	full_list_1024_angles_grid
REVIEW_HEAD_TESTS += \
	stream_peak_beat_rate \
	stream_peak_beat_rate_stall \
	stream_frame_reports_across_generations \
	stream_irq_clears_meet_events

FULL_TESTS += $(REVIEW_FULL_TESTS)
HEAD_TESTS += $(REVIEW_HEAD_TESTS)
LONG_FULL += $(REVIEW_LONG_TESTS)

# RUN cleared and set again within a few core cycles, ABORT stopping the
# engine around a window opening, and STATUS.RUNNING read through a run,
# both builds
RUN_EDGE_TESTS := \
	run_clear_set_back_to_back \
	abort_at_window_opening \
	status_running_steady_in_run

FULL_TESTS += $(RUN_EDGE_TESTS)
HEAD_TESTS += $(RUN_EDGE_TESTS)
