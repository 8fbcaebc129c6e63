BACKEND_FULL_TESTS := \
	backend_registers_and_tables \
	backend_size_s1_nc256 \
	backend_size_s12_nc16 \
	backend_size_n1024 \
	backend_cfar_arm_modes \
	backend_cfar_os_ranks \
	backend_cfar_limits \
	backend_list_fill_at_m \
	backend_doppler_wrap_and_edges \
	backend_list_record_slverr \
	backend_read_decerr \
	backend_core_reset_mid_list \
	backend_adc_reset_mid_list \
	backend_abort_mid_doppler \
	backend_dr1_last_write_back_stall \
	backend_dr7_back_to_back_pairs \
	backend_dr8_strong_target_hann \
	review_list_abort_second_burst_addressed

# Default-frame and chapter-example runs
BACKEND_LONG_TESTS := \
	backend_size_default \
	backend_chapter_example

# Float checks that the back-end cases call on their own files
export CTG_PY_DIR := $(ROOT)/dv/py

# RD-map monitor, bound into ctg_cfar beside the full build's checkers
RD_MONITOR_SV := $(ROOT)/dv/harness/ctg_rd_cell_monitor.sv
RD_MONITOR_F := $(BUILD)/full_monitor.f
RD_MONITOR_BASE_F := $(FULL_SVA_F)
$(RD_MONITOR_F): $(RD_MONITOR_SV) $(RD_MONITOR_BASE_F)
	@mkdir -p $(dir $@)
	printf '%s\n' '-f $(RD_MONITOR_BASE_F)' '$(RD_MONITOR_SV)' > $@
$(FULL_BIN): $(RD_MONITOR_F)
$(FULL_BIN): FULL_SVA_F := $(RD_MONITOR_F)
$(FULL_BIN): VERILATOR_FLAGS += -CFLAGS -DCTG_RD_MONITOR
