ANGLE_FULL_TESTS := \
	angle_registers_and_tables \
	angle_disabled_fields_zero \
	angle_tables_written_during_doppler \
	angle_point_targets_s12 \
	angle_tdm_moving_targets_s6 \
	angle_grid_edges_s4 \
	angle_calibration_phase_codes \
	angle_dr1_fetch_after_write_back \
	angle_random_s1_nc16_16x1 \
	angle_random_s3_nc64_5x3 \
	angle_target4_reduced \
	angle_dr5_fetch_queue \
	angle_ar1_fetch_s12_one_vector \
	angle_ar1_fetch_s12_nc16_one_vector \
	angle_ar1_fetch_s12_nc64_one_vector \
	angle_ar1_fetch_s12_nc64_r64_one_vector \
	angle_empty_list_after_detections \
	angle_abort_in_phase_then_frame

# Larger sizes and target 4 on the default frame
ANGLE_LONG_TESTS := \
	angle_random_s12_nc16_32x16 \
	angle_random_s2_nc256_1x1 \
	angle_latency_s12_nc64 \
	angle_target4_default \
	angle_ar1_fetch_s12_vector_sweep

ANGLE_TARGET4 := angle_target4_default
