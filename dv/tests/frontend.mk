FRONTEND_HEAD_TESTS := \
	frontend_decimation_counts \
	frontend_decimation_tight_switch \
	frontend_dc_removal \
	frontend_ifm_blanking \
	frontend_blanked_chirp_bfp \
	frontend_chirp_overrun \
	frontend_reset_adc_mid_chirp \
	frontend_reset_core_in_fft \
	frontend_range_window_table \
	size_switch_large_small_large \
	size_switch_small_large_twice \
	stream_stall_random_reduced \
	stream_stall_lost_beats \
	stream_descriptor_fifo_full \
	stream_descriptor_fifo_full_frame_aborted

FRONTEND_FULL_TESTS := \
	frontend_full_decim2_cube \
	full_write_stall_random \
	full_drop_pending_frame_restart \
	full_dropped_frames_never_written

# Longer variants
FRONTEND_LONG_TESTS := \
	frontend_decimation_counts_long \
	frontend_chirp_overrun_long \
	target2_stream_stall_random

FRONTEND_LONG_FULL_TESTS := \
	full_write_stall_random_default
