# AXI4 memory port cases, full build
PORTS_FULL_TESTS := \
	ports_read_data_back_to_back \
	ports_write_responses_bunched \
	ports_write_responses_held_to_limit \
	ports_readies_toggle_every_cycle \
	ports_readies_low_long \
	ports_random_handshakes \
	ports_random_handshakes_angles \
	ports_doppler_fetch_read_errors \
	ports_doppler_fetch_errors_zeroed \
	ports_write_back_write_errors \
	ports_list_write_errors \
	ports_angle_fetch_read_errors \
	ports_angle_fetch_burst_errors \
	ports_angle_fetch_last_beat_error

# The random handshakes at larger sizes, over a minute each
PORTS_LONG_TESTS := ports_random_handshakes_s12_nc16 ports_random_handshakes_default

# AXI4-Lite register port cases, both builds
PORTS_BOTH_TESTS := \
	registers_port_aw_before_w \
	registers_port_w_before_aw \
	registers_port_aw_w_same_cycle \
	registers_port_writes_bready_low \
	registers_port_reads_meet_writes \
	registers_port_side_effects_meet \
	registers_port_first_cycle_after_reset \
	registers_err_clears_meet_events \
	registers_err_count_saturates \
	registers_abort_before_first_ramp

# Register cases of the head build
PORTS_HEAD_TESTS := stream_skipped_clears_meet_chirps
