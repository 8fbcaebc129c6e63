# AXI4 memory port cases, full build
PORTS_FULL_TESTS := \
	ports_read_data_back_to_back \
	ports_write_responses_bunched \
	ports_readies_toggle_every_cycle \
	ports_readies_low_long \
	ports_doppler_fetch_read_errors \
	ports_write_back_write_errors \
	ports_list_write_errors
